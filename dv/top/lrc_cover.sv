// Cover points of the top-level test plan, bound into lrc_top.
module lrc_cover
  import lrc_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG
) (
    // verilator lint_off UNUSEDSIGNAL
    // Each cover point reads only the fields it needs
    input logic                                          clk,
    input logic                                          rst_n,
    input axi_req_t                                      s_axi_req,
    input axi_resp_t                                     s_axi_resp,
    input axi_req_t                                      m_axi_req,
    input axi_resp_t                                     m_axi_resp,
    input apb_resp_t                                     apb_resp,
    input logic                    [                3:0] intx,
    input logic                                          link_tx_valid,
    input logic                                          link_tx_ready,
    input link_beat_t                                    link_tx,
    input logic                                          link_rx_valid,
    input link_beat_t                                    link_rx,
    input logic                                          link_up,
    input logic                                          link_hot_reset_req,
    input logic                                          link_disable_req,
    input settings_t                                     settings,
    input drain_t                                        drain,
    input drain_status_t                                 drain_status,
    input dl_state_e                                     dl_state,
    input ecc_event_t              [       NUM_RAMS-1:0] ecc,
    input fc_credits_t                                   rx_credits,
    input dllp_request_t                                 dllp_request,
    input acknak_t                                       acknak_received,
    input rx_verdict_t                                   rx_verdict,
    input cpl_lookup_t             [                2:0] cpl_lookup,
    input logic                                          tlp_valid,
    input logic                                          tlp_ready,
    input tlp_beat_t                                     tlp,
    input logic                                          p_valid,
    input logic                                          p_ready,
    input tlp_beat_t                                     p_tlp,
    input cfg_access_t                                   ecam_request,
    input logic                                          ecam_ready,
    input logic                                          read_ticket_valid,
    input logic                                          read_ticket_ready,
    input lrc_outbound_pkg::read_ticket_t                read_ticket,
    input logic                                          write_valid,
    input logic                                          write_ready,
    input inbound_request_t                              write_request,
    input logic                                          np_head_valid,
    input logic                                          np_head_pop,
    input logic                                          cpl_head_valid,
    input logic                                          cpl_head_pop,
    input lrc_receive_pkg::stamp_t                       cpl_head_stamp,
    input logic                                          np_cancel_valid
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned HOLD_CYCLES = 2000;  // test holds last 3,000 cycles
  localparam int unsigned STALL_CYCLES = 16;  // manager holds, writes finish early in them
  localparam int unsigned WAIT_CYCLES = 32;
  localparam int unsigned RATE_WINDOW = 1024;
  localparam int unsigned RATE_BEATS = 768;  // 48 of 64 bytes per cycle
  localparam int unsigned BEAT_BITS = $clog2(RATE_WINDOW) + 1;
  localparam int unsigned LATENCY_LIMIT = 12;
  localparam int unsigned RING_DWS = CFG.posted_ring_bytes / 4;
  localparam int unsigned POSTED_PTR_BITS = $clog2(RING_DWS) + 1;
  localparam int unsigned RING_ROOM_DWS = 64;  // one 256-byte TLP
  localparam int unsigned SLOW_LTSSM_CYCLES = 2000;  // slow LTSSM takes 3,000 down and 2,400 back

  // ===========================================================================
  // HANDSHAKES
  // ===========================================================================
  logic s_aw_take;
  logic s_w_take;
  logic s_b_take;
  logic s_ar_take;
  logic s_r_take;
  logic m_aw_take;
  logic m_w_take;
  logic m_b_take;
  logic m_ar_take;
  logic m_r_take;
  logic tlp_start;
  logic p_start;

  assign s_aw_take = s_axi_req.aw_valid && s_axi_resp.aw_ready;
  assign s_w_take  = s_axi_req.w_valid && s_axi_resp.w_ready;
  assign s_b_take  = s_axi_resp.b_valid && s_axi_req.b_ready;
  assign s_ar_take = s_axi_req.ar_valid && s_axi_resp.ar_ready;
  assign s_r_take  = s_axi_resp.r_valid && s_axi_req.r_ready;
  assign m_aw_take = m_axi_req.aw_valid && m_axi_resp.aw_ready;
  assign m_w_take  = m_axi_req.w_valid && m_axi_resp.w_ready;
  assign m_b_take  = m_axi_resp.b_valid && m_axi_req.b_ready;
  assign m_ar_take = m_axi_req.ar_valid && m_axi_resp.ar_ready;
  assign m_r_take  = m_axi_resp.r_valid && m_axi_req.r_ready;
  assign tlp_start = tlp_valid && tlp_ready && tlp.sop;
  assign p_start   = p_valid && p_ready && p_tlp.sop;

  // ===========================================================================
  // HELPERS
  // ===========================================================================
  function automatic logic strobe_gap(input logic [BYTES_PER_BEAT-1:0] strobe);
    logic [BYTES_PER_BEAT-1:0] lowest;
    lowest = strobe & (~strobe + 1'b1);
    return strobe != '0 && ((strobe + lowest) & strobe) != '0;
  endfunction

  function automatic logic [15:0] step(input logic [15:0] count);
    return count + 16'(count != '1);
  endfunction

  function automatic logic [10:0] mps_dw(input logic [2:0] max_payload);
    return 11'd32 << max_payload;
  endfunction

  // A completion that ends on a 64-byte boundary short of MPS, with more to follow
  function automatic logic rcb_cut(input tlp_hdr_t hdr, input logic [2:0] max_payload);
    logic [12:0] total;
    logic [12:0] carried;
    logic [ 5:0] end_offset;
    total      = (hdr.byte_count == '0) ? 13'd4096 : 13'(hdr.byte_count);
    carried    = 13'({hdr_length_dw(hdr.length), 2'b00}) - 13'(hdr.lower_address[1:0]);
    end_offset = {hdr.lower_address[5:2], 2'b00} + {hdr.length[3:0], 2'b00};
    return hdr.fmt_type == FT_CPLD && total > carried && end_offset == '0 &&
        hdr_length_dw(hdr.length) < mps_dw(max_payload);
  endfunction

  // ===========================================================================
  // OUTSTANDING AND WAIT COUNTERS
  // ===========================================================================
  logic [15:0] s_aw_open;  // AW taken, last W not yet
  logic [15:0] m_writes_open;  // AW taken, B not yet
  logic [15:0] m_reads_open;  // AR taken, last R not yet
  logic [15:0] reset_quiet_cycles;
  logic [15:0] hold_b_cycles;
  logic [15:0] hold_r_cycles;
  logic [15:0] hold_aw_cycles;
  logic [15:0] hold_w_cycles;
  logic [15:0] hold_ar_cycles;
  logic [ 7:0] hold_ar_writes;
  logic [15:0] m_ar_stall_cycles;
  logic [15:0] m_r_stall_cycles;
  logic [15:0] read_wait_cycles;
  logic [15:0] cpl_wait_cycles;
  logic [15:0] ido_wait_cycles;
  logic [15:0] read_stall_cycles;  // outbound read waiting to issue
  logic [15:0] disable_wait_cycles;  // disable requested, link still up
  logic [15:0] down_wait_cycles;  // link down and held by no request
  logic        quiet;

  assign quiet = !s_axi_resp.aw_ready && !s_axi_resp.w_ready && !s_axi_resp.ar_ready &&
      !apb_resp.pready && !link_tx_valid;

  // Reset quiet count runs while rst_n is low, so it has no asynchronous reset
  always_ff @(posedge clk) begin
    if (rst_n) reset_quiet_cycles <= '0;
    else if (!quiet) reset_quiet_cycles <= '0;
    else if (reset_quiet_cycles != '1) reset_quiet_cycles <= reset_quiet_cycles + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_aw_open           <= '0;
      m_writes_open       <= '0;
      m_reads_open        <= '0;
      hold_b_cycles       <= '0;
      hold_r_cycles       <= '0;
      hold_aw_cycles      <= '0;
      hold_w_cycles       <= '0;
      hold_ar_cycles      <= '0;
      hold_ar_writes      <= '0;
      m_ar_stall_cycles   <= '0;
      m_r_stall_cycles    <= '0;
      read_wait_cycles    <= '0;
      cpl_wait_cycles     <= '0;
      ido_wait_cycles     <= '0;
      read_stall_cycles   <= '0;
      disable_wait_cycles <= '0;
      down_wait_cycles    <= '0;
    end else begin
      s_aw_open <= s_aw_open + 16'(s_aw_take) - 16'(s_w_take && s_axi_req.w.last);
      m_writes_open <= m_writes_open + 16'(m_aw_take) - 16'(m_b_take);
      m_reads_open <= m_reads_open + 16'(m_ar_take) - 16'(m_r_take && m_axi_resp.r.last);

      // subordinate channels held by the testbench
      hold_b_cycles <= (s_axi_resp.b_valid && !s_axi_req.b_ready) ? step(hold_b_cycles) : '0;
      hold_r_cycles <= (s_axi_resp.r_valid && !s_axi_req.r_ready) ? step(hold_r_cycles) : '0;
      hold_aw_cycles <= (s_axi_req.w_valid && s_aw_open == '0 && !s_axi_req.aw_valid) ?
          step(hold_aw_cycles) : '0;
      hold_w_cycles <= (s_aw_open != '0 && !s_axi_req.w_valid) ? step(hold_w_cycles) : '0;
      if (s_axi_req.ar_valid) begin
        hold_ar_cycles <= '0;
        hold_ar_writes <= '0;
      end else begin
        hold_ar_cycles <= step(hold_ar_cycles);
        hold_ar_writes <= hold_ar_writes + 8'(s_b_take && hold_ar_writes != '1);
      end

      // manager channels held by the host
      m_ar_stall_cycles <= (m_axi_req.ar_valid && !m_axi_resp.ar_ready) ? step(m_ar_stall_cycles) : '0;
      m_r_stall_cycles <= (m_reads_open != '0 && !m_axi_resp.r_valid) ? step(m_r_stall_cycles) : '0;

      // ordering waits in lrc_order and lrc_tx_tl
      read_wait_cycles <= (np_head_valid && !np_head_pop && m_writes_open != '0) ?
          step(read_wait_cycles) : (np_head_pop ? '0 : read_wait_cycles);
      cpl_wait_cycles <= (cpl_head_valid && !cpl_head_pop && m_writes_open != '0) ?
          step(cpl_wait_cycles) : (cpl_head_pop ? '0 : cpl_wait_cycles);
      ido_wait_cycles <= (settings.ido_completion_enable && u_tx_tl.cpl_head_valid &&
                          !u_tx_tl.cpl_ordered && u_tx_tl.p_waiting) ? step(ido_wait_cycles) : '0;
      read_stall_cycles <= (u_axi_out.u_read.gen_valid && !u_axi_out.u_read.issue) ?
          step(read_stall_cycles) : '0;

      // link partner slow to leave and to return
      disable_wait_cycles <= (link_disable_req && link_up) ? step(disable_wait_cycles) : '0;
      down_wait_cycles <= (!link_up && !link_disable_req && !link_hot_reset_req) ?
          step(down_wait_cycles) : '0;
    end
  end

  // ===========================================================================
  // ADDRESS TRACKING
  // ===========================================================================
  logic [AXI_ADDR_BITS-1:0] s_last_aw_address;
  logic                     s_b_since_aw;
  logic [             63:0] p_next_address;  // address after the last posted run
  logic                     p_last_full;  // last posted run carried exactly MPS

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_last_aw_address <= '0;
      s_b_since_aw      <= 1'b0;
      p_next_address    <= '0;
      p_last_full       <= 1'b0;
    end else begin
      if (s_aw_take) begin
        s_last_aw_address <= s_axi_req.aw.addr;
        s_b_since_aw      <= 1'b0;
      end else if (s_b_take) begin
        s_b_since_aw <= 1'b1;
      end
      if (p_start) begin
        p_next_address <= p_tlp.hdr.address + 64'({hdr_length_dw(p_tlp.hdr.length), 2'b00});
        p_last_full    <= hdr_length_dw(p_tlp.hdr.length) == mps_dw(settings.max_payload);
      end
    end
  end

  // ===========================================================================
  // RATE WINDOWS
  // ===========================================================================
  logic [$clog2(RATE_WINDOW)-1:0] window_cycle;
  logic [        BEAT_BITS-1:0]   tx_beats;
  logic [        BEAT_BITS-1:0]   rx_beats;
  logic                           window_end;

  assign window_end = window_cycle == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_cycle <= '0;
      tx_beats     <= '0;
      rx_beats     <= '0;
    end else begin
      window_cycle <= window_cycle + 1'b1;
      tx_beats     <= window_end ? '0 : tx_beats + BEAT_BITS'(tlp_valid && tlp_ready);
      rx_beats     <= window_end ? '0 : rx_beats + BEAT_BITS'(m_w_take);
    end
  end

  // ===========================================================================
  // COVER POINTS
  // ===========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking

  // reset and link bring-up
  cp_reset_quiet: cover property ($rose(rst_n) && reset_quiet_cycles >= 16'd16);
  cp_fc_init: cover property (disable iff (!rst_n)
      $rose(dl_state == DL_ACTIVE) && rx_credits.p.hdr == 8'd127 && rx_credits.p.data == 12'd2044 &&
      rx_credits.np.hdr == 8'd127 && rx_credits.np.data == 12'd16 && rx_credits.cpl.hdr_inf &&
      rx_credits.cpl.data_inf);
  cp_reset_link_up: cover property ($fell(rst_n) && link_up);

  // outbound decode
  cp_decerr_read: cover property (disable iff (!rst_n) s_r_take && s_axi_resp.r.resp == AXI_RESP_DECERR);
  cp_decerr_write: cover property (disable iff (!rst_n) s_b_take && s_axi_resp.b.resp == AXI_RESP_DECERR);
  cp_ecam_local: cover property (disable iff (!rst_n) ecam_request.valid && ecam_ready);
  cp_ecam_type0: cover property (disable iff (!rst_n)
      tlp_start && (tlp.hdr.fmt_type == FT_CFGRD0 || tlp.hdr.fmt_type == FT_CFGWR0));
  cp_ecam_type1: cover property (disable iff (!rst_n)
      tlp_start && (tlp.hdr.fmt_type == FT_CFGRD1 || tlp.hdr.fmt_type == FT_CFGWR1));
  cp_ecam_none: cover property (disable iff (!rst_n)
      read_ticket_valid && read_ticket_ready && read_ticket.answer == lrc_outbound_pkg::ANSWER_ALL_ONES);

  // outbound writes and reads
  cp_mwr32: cover property (disable iff (!rst_n) tlp_start && tlp.hdr.fmt_type == FT_MWR32);
  cp_mwr64: cover property (disable iff (!rst_n) tlp_start && tlp.hdr.fmt_type == FT_MWR64);
  cp_first_last_be: cover property (disable iff (!rst_n)
      p_start && hdr_length_dw(p_tlp.hdr.length) > 11'd1 && p_tlp.hdr.first_be != 4'hF &&
      p_tlp.hdr.last_be != 4'hF);
  cp_split_mps: cover property (disable iff (!rst_n)
      p_start && p_tlp.hdr.address == p_next_address && p_last_full);
  cp_split_4k: cover property (disable iff (!rst_n)
      p_start && p_tlp.hdr.address == p_next_address && p_tlp.hdr.address[11:0] == '0);
  cp_strobe_gap: cover property (disable iff (!rst_n) s_w_take && strobe_gap(s_axi_req.w.strb));
  cp_raw_same_address: cover property (disable iff (!rst_n)
      s_ar_take && s_b_since_aw && s_axi_req.ar.addr == s_last_aw_address);
  cp_latency_ar: cover property (disable iff (!rst_n)
      s_ar_take ##[1:LATENCY_LIMIT]
      (link_tx_valid && link_tx_ready && (link_tx.start & ~link_tx.start_dllp) != '0));

  // subordinate channels held
  cp_hold_aw: cover property (disable iff (!rst_n) s_aw_take && hold_aw_cycles >= 16'(HOLD_CYCLES));
  cp_hold_w: cover property (disable iff (!rst_n) s_w_take && hold_w_cycles >= 16'(HOLD_CYCLES));
  cp_hold_b: cover property (disable iff (!rst_n) s_b_take && hold_b_cycles >= 16'(HOLD_CYCLES));
  cp_hold_ar: cover property (disable iff (!rst_n)
      s_ar_take && hold_ar_cycles >= 16'(HOLD_CYCLES) && hold_ar_writes >= 8'd4);
  cp_hold_r: cover property (disable iff (!rst_n) s_r_take && hold_r_cycles >= 16'(HOLD_CYCLES));

  // inbound path
  cp_dma_write: cover property (disable iff (!rst_n)
      write_valid && write_ready && !write_request.msi && !write_request.no_write);
  cp_msi: cover property (disable iff (!rst_n) write_valid && write_ready && write_request.msi);
  cp_rcb_split: cover property (disable iff (!rst_n) tlp_start && rcb_cut(tlp.hdr, settings.max_payload));
  cp_read_256: cover property (disable iff (!rst_n)
      m_ar_take && settings.max_payload == 3'd0 && m_axi_req.ar.len == 8'd3 && m_axi_req.ar.size == 3'd6);
  cp_read_slots: cover property (disable iff (!rst_n)
      32'(u_axi_in.u_read.slots_used) == CFG.read_slots);
  cp_posted_past_read: cover property (disable iff (!rst_n)
      m_b_take && (m_ar_stall_cycles >= 16'(STALL_CYCLES) || m_r_stall_cycles >= 16'(STALL_CYCLES)));
  cp_strict: cover property (disable iff (!rst_n)
      u_axi_in.u_write.job_head_valid && u_axi_in.u_write.job_head.axi && u_axi_in.u_write.strict_wait);

  // ordering
  cp_ar_after_b: cover property (disable iff (!rst_n) np_head_pop && read_wait_cycles >= 16'(WAIT_CYCLES));
  cp_cpl_wait_b: cover property (disable iff (!rst_n) cpl_head_pop && cpl_wait_cycles >= 16'(WAIT_CYCLES));
  cp_cpl_ro: cover property (disable iff (!rst_n)
      cpl_head_pop && !cpl_head_stamp.stamped && m_writes_open != '0);
  cp_ido_completion: cover property (disable iff (!rst_n)
      u_tx_tl.cpl_head_valid && ido_wait_cycles >= 16'(HOLD_CYCLES));
  cp_intx_assert: cover property (disable iff (!rst_n) $rose(intx[0]));
  cp_intx_deassert: cover property (disable iff (!rst_n) $fell(intx[0]));

  // latency and rate
  cp_latency_cpl: cover property (disable iff (!rst_n)
      (link_rx_valid && link_rx.stop != '0) ##[1:LATENCY_LIMIT] $rose(s_axi_resp.r_valid));
  cp_rate_tx: cover property (disable iff (!rst_n) window_end && tx_beats >= BEAT_BITS'(RATE_BEATS));
  cp_rate_rx: cover property (disable iff (!rst_n) window_end && rx_beats >= BEAT_BITS'(RATE_BEATS));

  // link errors
  cp_nak_sent: cover property (disable iff (!rst_n) dllp_request.acknak.valid && dllp_request.acknak.nak);
  cp_nak_received: cover property (disable iff (!rst_n) acknak_received.valid && acknak_received.nak);

  // containment and drain
  cp_contain_message: cover property (disable iff (!rst_n) $rose(u_err.contain_cause[1]));
  cp_release_refused: cover property (disable iff (!rst_n) $rose(u_err.refused));
  cp_hot_reset_drain: cover property (disable iff (!rst_n)
      link_hot_reset_req && drain.drain && !drain_status.outbound_answered);
  cp_surprise_down: cover property (disable iff (!rst_n)
      $fell(link_up) && !link_disable_req && !link_hot_reset_req);
  cp_slow_disable: cover property (disable iff (!rst_n)
      $fell(link_up) && disable_wait_cycles >= 16'(SLOW_LTSSM_CYCLES));
  cp_slow_retrain: cover property (disable iff (!rst_n)
      $rose(link_up) && down_wait_cycles >= 16'(SLOW_LTSSM_CYCLES));
  cp_timeout_storm: cover property (disable iff (!rst_n) u_err.storm_trigger);
  cp_aw_deadline: cover property (disable iff (!rst_n) u_tag_tracker.b_timeout_event);

  // design review cases
  cp_ring_full_bad_tlp: cover property (disable iff (!rst_n)
      POSTED_PTR_BITS'(u_rx_tl.u_posted_ring.u_ring.commit_pos - u_rx_tl.u_posted_ring.u_ring.free_pos) >
      POSTED_PTR_BITS'(RING_DWS - RING_ROOM_DWS) &&
      ((rx_verdict.valid[0] && rx_verdict.kind[0] != VERDICT_GOOD) ||
       (rx_verdict.valid[1] && rx_verdict.kind[1] != VERDICT_GOOD)));
  cp_ecc_ram0: cover property (disable iff (!rst_n) ecc[RAM_REPLAY].uncorrectable);
  cp_ecc_ram1: cover property (disable iff (!rst_n) ecc[RAM_REPLAY_INDEX].uncorrectable);
  cp_ecc_ram2: cover property (disable iff (!rst_n) ecc[RAM_POSTED_RING].uncorrectable);
  cp_ecc_ram3: cover property (disable iff (!rst_n) ecc[RAM_CPL_RING].uncorrectable);
  cp_ecc_ram4: cover property (disable iff (!rst_n) ecc[RAM_READ_BUFFER].uncorrectable);
  cp_ecc_ram5: cover property (disable iff (!rst_n) ecc[RAM_TX_POSTED].uncorrectable);
  cp_cancel_queued: cover property (disable iff (!rst_n) np_cancel_valid);
  cp_three_headers: cover property (disable iff (!rst_n)
      u_rx_tl.u_parse.rx_valid && u_rx_tl.u_parse.seg_hdr_event == '1);
  cp_two_cpl_per_beat: cover property (disable iff (!rst_n)
      u_rx_tl.u_parse.rx_valid && cpl_lookup[0].valid && cpl_lookup[1].valid);
  cp_np_write_parked: cover property (disable iff (!rst_n)
      u_axi_out.u_park.park_push && read_stall_cycles >= 16'(HOLD_CYCLES));
  cp_late_completion: cover property (disable iff (!rst_n)
      u_tag_tracker.u_table.rel_take &&
      u_tag_tracker.u_table.quarantined[u_tag_tracker.u_table.rel_tag]);
`endif

endmodule

bind lrc_top lrc_cover #(.CFG(CFG)) u_cover (.*);
