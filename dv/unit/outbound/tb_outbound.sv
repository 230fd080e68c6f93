// Unit testbench top: lrc_axi_out and lrc_tag_tracker with flat AXI and stand-in ports.
module tb_outbound
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter bit REDUCED = 1'b0  // LRC_FORMAL_CONFIG instead of the default
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // settings
    input  logic [NUM_WINDOWS-1:0]       win_enable,
    input  logic [NUM_WINDOWS-1:0][ 1:0] win_kind,
    input  logic [NUM_WINDOWS-1:0][63:0] win_base,
    input  logic [NUM_WINDOWS-1:0][63:0] win_limit,
    input  logic [NUM_WINDOWS-1:0][63:0] win_target,
    input  logic [            7:0]       primary_bus,
    input  logic [            7:0]       secondary_bus,
    input  logic [            7:0]       subordinate_bus,
    input  logic [           15:0]       requester_id,
    input  logic [            2:0]       max_payload,
    input  logic                         ten_bit_tag_enable,
    input  logic [           31:0]       cpl_timeout_cycles,
    input  logic [            7:0]       crs_retry_count,
    input  logic                         crs_visible,
    input  logic                         drain_drain,
    input  logic                         drain_link_reset,
    // AXI subordinate
    input  logic [            7:0]       s_axi_awid,
    input  logic [           63:0]       s_axi_awaddr,
    input  logic [            7:0]       s_axi_awlen,
    input  logic [            2:0]       s_axi_awsize,
    input  logic [            1:0]       s_axi_awburst,
    input  logic                         s_axi_awvalid,
    output logic                         s_axi_awready,
    input  logic [          511:0]       s_axi_wdata,
    input  logic [           63:0]       s_axi_wstrb,
    input  logic                         s_axi_wlast,
    input  logic                         s_axi_wvalid,
    output logic                         s_axi_wready,
    output logic [            7:0]       s_axi_bid,
    output logic [            1:0]       s_axi_bresp,
    output logic                         s_axi_bvalid,
    input  logic                         s_axi_bready,
    input  logic [            7:0]       s_axi_arid,
    input  logic [           63:0]       s_axi_araddr,
    input  logic [            7:0]       s_axi_arlen,
    input  logic [            2:0]       s_axi_arsize,
    input  logic [            1:0]       s_axi_arburst,
    input  logic                         s_axi_arvalid,
    output logic                         s_axi_arready,
    output logic [            7:0]       s_axi_rid,
    output logic [          511:0]       s_axi_rdata,
    output logic [            1:0]       s_axi_rresp,
    output logic                         s_axi_rlast,
    output logic                         s_axi_rvalid,
    input  logic                         s_axi_rready,
    // TLPs
    output logic                         p_valid,
    input  logic                         p_ready,
    output logic [          127:0]       p_hdr,
    output logic                         p_sop,
    output logic                         p_eop,
    output logic [          511:0]       p_data,
    output logic                         np_valid,
    input  logic                         np_ready,
    output logic [          127:0]       np_hdr,
    output logic [          511:0]       np_data,
    input  logic                         np_sent_valid,
    input  logic [            9:0]       np_sent_tag,
    input  logic                         np_cancel_valid,
    input  logic [            9:0]       np_cancel_tag,
    output logic [          255:0]       tag_expired,
    // receive side
    input  logic [            2:0]       lookup_valid,
    input  logic [            2:0][ 9:0] lookup_tag,
    input  logic [            2:0][15:0] lookup_requester_id,
    input  logic [            2:0][11:0] lookup_byte_count,
    input  logic [            2:0][ 6:0] lookup_lower_address,
    input  logic [            2:0][10:0] lookup_length,
    input  logic [            2:0][ 2:0] lookup_status,
    output logic [            2:0]       match_valid,
    output logic [            2:0]       match_expected,
    output logic [            2:0]       match_last,
    input  logic                         release_valid,
    output logic                         release_ready,
    input  logic [          127:0]       release_hdr,
    input  logic [           13:0]       release_ring_pos,
    input  logic [            1:0]       ahead_valid,
    input  logic [            1:0][127:0] ahead_hdr,
    input  logic [            1:0][ 13:0] ahead_ring_pos,
    output logic                         ring_read_valid,
    output logic [            8:0]       ring_read_line,
    output logic                         ring_read_second,
    input  logic                         ring_data_valid,
    input  logic [         1023:0]       ring_data,
    input  logic [           15:0]       ring_data_uncorrectable,
    output logic [           13:0]       ring_free_ptr,
    // configuration space and status
    output logic                         cfg_valid,
    output logic                         cfg_write,
    output logic [            9:0]       cfg_dw_index,
    output logic [            3:0]       cfg_byte_enable,
    output logic [           31:0]       cfg_wdata,
    input  logic                         cfg_ready,
    input  logic                         cfg_answer_valid,
    input  logic [           31:0]       cfg_answer_rdata,
    output logic                         outbound_answered,
    output logic [            8:0]       quarantine_count,
    output logic                         err_timeout,
    output logic                         err_unexpected,
    output logic [          127:0]       err_log_hdr
);

  localparam lrc_config_t CFG = REDUCED ? LRC_FORMAL_CONFIG : LRC_DEFAULT_CONFIG;
  localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags);

  // ===========================================================================
  // SETTINGS AND AXI STRUCTS
  // ===========================================================================
  settings_t settings;
  drain_t    drain;
  axi_req_t  s_axi_req;
  axi_resp_t s_axi_resp;

  always_comb begin
    settings                    = '0;
    settings.primary_bus        = primary_bus;
    settings.secondary_bus      = secondary_bus;
    settings.subordinate_bus    = subordinate_bus;
    settings.requester_id       = requester_id;
    settings.max_payload        = max_payload;
    settings.ten_bit_tag_enable = ten_bit_tag_enable;
    settings.cpl_timeout_cycles = cpl_timeout_cycles;
    settings.crs_retry_count    = crs_retry_count;
    settings.crs_visible        = crs_visible;
    for (int i = 0; i < NUM_WINDOWS; i++) begin
      settings.window[i].enable = win_enable[i];
      settings.window[i].kind   = window_kind_e'(win_kind[i]);
      settings.window[i].base   = win_base[i];
      settings.window[i].limit  = win_limit[i];
      settings.window[i].target = win_target[i];
    end
    drain            = '0;
    drain.contain    = drain_drain;
    drain.drain      = drain_drain;
    drain.link_reset = drain_link_reset;
  end

  always_comb begin
    s_axi_req          = '0;
    s_axi_req.aw.id    = s_axi_awid;
    s_axi_req.aw.addr  = s_axi_awaddr;
    s_axi_req.aw.len   = s_axi_awlen;
    s_axi_req.aw.size  = s_axi_awsize;
    s_axi_req.aw.burst = s_axi_awburst;
    s_axi_req.aw_valid = s_axi_awvalid;
    s_axi_req.w.data   = s_axi_wdata;
    s_axi_req.w.strb   = s_axi_wstrb;
    s_axi_req.w.last   = s_axi_wlast;
    s_axi_req.w_valid  = s_axi_wvalid;
    s_axi_req.b_ready  = s_axi_bready;
    s_axi_req.ar.id    = s_axi_arid;
    s_axi_req.ar.addr  = s_axi_araddr;
    s_axi_req.ar.len   = s_axi_arlen;
    s_axi_req.ar.size  = s_axi_arsize;
    s_axi_req.ar.burst = s_axi_arburst;
    s_axi_req.ar_valid = s_axi_arvalid;
    s_axi_req.r_ready  = s_axi_rready;
  end

  assign s_axi_bid    = s_axi_resp.b.id;
  assign s_axi_bresp  = s_axi_resp.b.resp;
  assign s_axi_bvalid = s_axi_resp.b_valid;
  assign s_axi_rid    = s_axi_resp.r.id;
  assign s_axi_rdata  = s_axi_resp.r.data;
  assign s_axi_rresp  = s_axi_resp.r.resp;
  assign s_axi_rlast  = s_axi_resp.r.last;
  assign s_axi_rvalid = s_axi_resp.r_valid;

  // ===========================================================================
  // UNITS
  // ===========================================================================
  tlp_beat_t                         p_tlp;
  tlp_beat_t                         np_tlp;
  cfg_access_t                       cfg_request;
  cfg_answer_t                       cfg_answer;
  err_report_t                       out_err;
  err_report_t                       tracker_err;
  cpl_lookup_t  [               2:0] cpl_lookup;
  cpl_match_t   [               2:0] cpl_match;
  cpl_release_t                      cpl_release;
  cpl_ahead_t   [               1:0] cpl_ahead;
  pair_read_t                        cpl_ring_read;
  pair_data_t                        cpl_ring_data;

  logic                              rd_tag_valid;
  logic         [TAG_INDEX_BITS-1:0] rd_tag;
  logic                              np_tag_valid;
  logic         [TAG_INDEX_BITS-1:0] np_tag;
  logic                              rd_take_ready;
  logic                              rd_take_valid;
  logic                              rd_take_np;
  logic                              rd_take_phantom;
  tag_info_t                         rd_take_info;
  logic                              [8:0] rd_next_pieces;
  logic                              wr_take_valid;
  logic                              wr_take_discard;
  tag_info_t                         wr_take_info;
  logic                              read_ticket_valid;
  logic                              read_ticket_ready;
  read_ticket_t                      read_ticket;
  logic                              write_ticket_valid;
  logic                              write_ticket_ready;
  axi_id_t                           write_ticket_id;
  logic         [              31:0] write_ticket_time;
  logic         [               8:0] write_ticket_beats;
  logic                              read_abandon;
  logic                              park_expire;
  logic         [              31:0] now;
  logic                              write_done_valid;
  logic                              write_done_ready;
  write_done_t                       write_done;
  logic                              reissue_valid;
  logic                              reissue_ready;
  logic         [TAG_INDEX_BITS-1:0] reissue_tag;
  logic                              outbound_busy;
  logic         [  CFG.num_tags-1:0] tracker_expired;
  logic         [  TAG_INDEX_BITS:0] tracker_quarantine;

  assign cfg_answer.valid = cfg_answer_valid;
  assign cfg_answer.rdata = cfg_answer_rdata;

  always_comb begin
    for (int s = 0; s < 3; s++) begin
      cpl_lookup[s].valid         = lookup_valid[s];
      cpl_lookup[s].tag           = lookup_tag[s];
      cpl_lookup[s].requester_id  = lookup_requester_id[s];
      cpl_lookup[s].byte_count    = lookup_byte_count[s];
      cpl_lookup[s].lower_address = lookup_lower_address[s];
      cpl_lookup[s].length        = lookup_length[s];
      cpl_lookup[s].cpl_status    = lookup_status[s];
      match_valid[s]              = cpl_match[s].valid;
      match_expected[s]           = cpl_match[s].expected;
      match_last[s]               = cpl_match[s].last;
    end
  end

  assign cpl_release.hdr             = hdr_decode(release_hdr);
  assign cpl_release.ring_pos        = release_ring_pos;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      cpl_ahead[s].valid               = ahead_valid[s];
      cpl_ahead[s].completion.hdr      = hdr_decode(ahead_hdr[s]);
      cpl_ahead[s].completion.ring_pos = ahead_ring_pos[s];
    end
  end
  assign ring_read_valid             = cpl_ring_read.valid;
  assign ring_read_line              = cpl_ring_read.line;
  assign ring_read_second            = cpl_ring_read.second;
  assign cpl_ring_data.valid         = ring_data_valid;
  assign cpl_ring_data.data          = ring_data;
  assign cpl_ring_data.uncorrectable = ring_data_uncorrectable;

  lrc_axi_out #(
      .CFG(CFG)
  ) u_axi_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .settings          (settings),
      .drain             (drain),
      .now               (now),
      .s_axi_req         (s_axi_req),
      .s_axi_resp        (s_axi_resp),
      .aw_ready          (s_axi_awready),
      .w_ready           (s_axi_wready),
      .ar_ready          (s_axi_arready),
      .p_valid           (p_valid),
      .p_ready           (p_ready),
      .p_tlp             (p_tlp),
      .np_valid          (np_valid),
      .np_ready          (np_ready),
      .np_tlp            (np_tlp),
      .cfg_request       (cfg_request),
      .cfg_ready         (cfg_ready),
      .cfg_answer        (cfg_answer),
      .err               (out_err),
      .rd_tag_valid      (rd_tag_valid),
      .rd_tag            (rd_tag),
      .np_tag_valid      (np_tag_valid),
      .np_tag            (np_tag),
      .rd_take_ready     (rd_take_ready),
      .rd_take_valid     (rd_take_valid),
      .rd_take_np        (rd_take_np),
      .rd_take_phantom   (rd_take_phantom),
      .rd_take_info      (rd_take_info),
      .rd_next_pieces    (rd_next_pieces),
      .wr_take_valid     (wr_take_valid),
      .wr_take_discard   (wr_take_discard),
      .wr_take_info      (wr_take_info),
      .read_ticket_valid (read_ticket_valid),
      .read_ticket_ready (read_ticket_ready),
      .read_ticket       (read_ticket),
      .write_ticket_valid(write_ticket_valid),
      .write_ticket_ready(write_ticket_ready),
      .write_ticket_id   (write_ticket_id),
      .write_ticket_time (write_ticket_time),
      .write_ticket_beats(write_ticket_beats),
      .write_done_valid  (write_done_valid),
      .write_done_ready  (write_done_ready),
      .write_done        (write_done),
      .reissue_valid     (reissue_valid),
      .reissue_ready     (reissue_ready),
      .reissue_tag       (reissue_tag),
      .read_abandon      (read_abandon),
      .park_expire       (park_expire),
      .outbound_busy     (outbound_busy)
  );

  lrc_tag_tracker #(
      .CFG(CFG)
  ) u_tag_tracker (
      .clk               (clk),
      .rst_n             (rst_n),
      .settings          (settings),
      .drain             (drain),
      .s_axi_req         (s_axi_req),
      .s_axi_resp        (s_axi_resp),
      .np_sent_valid     (np_sent_valid),
      .np_sent_tag       (np_sent_tag),
      .np_cancel_valid   (np_cancel_valid),
      .np_cancel_tag     (np_cancel_tag),
      .tag_expired       (tracker_expired),
      .cpl_lookup        (cpl_lookup),
      .cpl_match         (cpl_match),
      .cpl_release_valid (release_valid),
      .cpl_release_ready (release_ready),
      .cpl_release       (cpl_release),
      .cpl_ahead         (cpl_ahead),
      .cpl_ring_read     (cpl_ring_read),
      .cpl_ring_data     (cpl_ring_data),
      .cpl_ring_free_ptr (ring_free_ptr),
      .outbound_answered (outbound_answered),
      .quarantine_count  (tracker_quarantine),
      .err               (tracker_err),
      .rd_tag_valid      (rd_tag_valid),
      .rd_tag            (rd_tag),
      .np_tag_valid      (np_tag_valid),
      .np_tag            (np_tag),
      .rd_take_ready     (rd_take_ready),
      .rd_take_valid     (rd_take_valid),
      .rd_take_np        (rd_take_np),
      .rd_take_phantom   (rd_take_phantom),
      .rd_take_info      (rd_take_info),
      .rd_next_pieces    (rd_next_pieces),
      .wr_take_valid     (wr_take_valid),
      .wr_take_discard   (wr_take_discard),
      .wr_take_info      (wr_take_info),
      .read_ticket_valid (read_ticket_valid),
      .read_ticket_ready (read_ticket_ready),
      .read_ticket       (read_ticket),
      .write_ticket_valid(write_ticket_valid),
      .write_ticket_ready(write_ticket_ready),
      .write_ticket_id   (write_ticket_id),
      .write_ticket_time (write_ticket_time),
      .write_ticket_beats(write_ticket_beats),
      .write_done_valid  (write_done_valid),
      .write_done_ready  (write_done_ready),
      .write_done        (write_done),
      .reissue_valid     (reissue_valid),
      .reissue_ready     (reissue_ready),
      .reissue_tag       (reissue_tag),
      .read_abandon      (read_abandon),
      .park_expire       (park_expire),
      .now               (now),
      .outbound_busy     (outbound_busy)
  );

  assign p_hdr           = hdr_encode(p_tlp.hdr);
  assign p_sop           = p_tlp.sop;
  assign p_eop           = p_tlp.eop;
  assign p_data          = p_tlp.data;
  assign np_hdr          = hdr_encode(np_tlp.hdr);
  assign np_data         = np_tlp.data;
  assign cfg_valid       = cfg_request.valid;
  assign cfg_write       = cfg_request.write;
  assign cfg_dw_index    = cfg_request.dw_index;
  assign cfg_byte_enable = cfg_request.byte_enable;
  assign cfg_wdata       = cfg_request.wdata;
  assign err_timeout     = tracker_err.set[ERR_CPL_TIMEOUT];
  assign err_unexpected  = tracker_err.set[ERR_UNEXPECTED_CPL];
  assign err_log_hdr     = tracker_err.log_hdr;

  // the reduced configuration has fewer tags
  assign tag_expired      = 256'(tracker_expired);
  assign quarantine_count = 9'(tracker_quarantine);

endmodule
