// PCI Express root port for one x8 link: AXI on the host side, packets on the link side.
module lrc_top
  import lrc_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    parameter type axi_req_t = lrc_pkg::axi_req_t,
    parameter type axi_resp_t = lrc_pkg::axi_resp_t,
    parameter type apb_req_t = lrc_pkg::apb_req_t,
    parameter type apb_resp_t = lrc_pkg::apb_resp_t
) (
    input  logic              clk,
    input  logic              rst_n,
    // outbound AXI subordinate
    input  axi_req_t          s_axi_req,
    output axi_resp_t         s_axi_resp,
    // inbound AXI manager
    output axi_req_t          m_axi_req,
    input  axi_resp_t         m_axi_resp,
    // registers
    input  apb_req_t          apb_req,
    output apb_resp_t         apb_resp,
    // interrupts
    output logic        [3:0] intx,
    output logic              err_cor,
    output logic              err_nonfatal,
    output logic              err_fatal,
    // link transmit
    output logic              link_tx_valid,
    input  logic              link_tx_ready,
    output link_beat_t        link_tx,
    // link receive
    input  logic              link_rx_valid,
    input  link_beat_t        link_rx,
    // link control
    input  logic              link_up,
    input  link_state_e       link_state,
    output logic              link_retrain_req,
    output logic              link_hot_reset_req,
    output logic              link_disable_req
);

  // ===========================================================================
  // CONFIGURATION CHECKS
  // ===========================================================================
  localparam int unsigned CPL_DRAW = cfg_cpl_draw(CFG);

  if (!cfg_num_tags_ok(CFG)) begin : g_num_tags_check
    $fatal(1, "lrc_top: %0d tags, not a power of two", CFG.num_tags);
  end

  if (!cfg_read_tags_ok(CFG)) begin : g_read_tags_check
    $fatal(1, "lrc_top: %0d read tags, a 4 KB read takes %0d", cfg_read_tags(CFG), MAX_READ_PIECES);
  end

  if (!cfg_cpl_ring_ok(CFG)) begin : g_cpl_ring_check
    $fatal(1, "lrc_top: %0d-byte completion ring with %0d non-posted tags, too small for a 4 KB read",
           CFG.cpl_ring_bytes, CFG.np_write_tags);
  end

  if (!cfg_cpl_queue_ok(CFG)) begin : g_cpl_queue_check
    $fatal(1, "lrc_top: %0d completion queue entries, tags draw %0d", CFG.cpl_hdr_depth, CPL_DRAW);
  end

  if (!cfg_posted_ring_ok(CFG)) begin : g_posted_ring_check
    $fatal(1, "lrc_top: %0d-byte posted ring, %0d data credits cover no 128-byte payload",
           CFG.posted_ring_bytes, cfg_posted_data_credits(CFG));
  end

  // ===========================================================================
  // RESET
  // ===========================================================================
  logic core_rst_n;

  lrc_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  // ===========================================================================
  // CONTROL
  // ===========================================================================
  settings_t                    settings;
  drain_t                       drain;
  drain_status_t                drain_status;
  dl_state_e                    dl_state;
  logic                         initfc2_sent;
  ecc_event_t    [NUM_RAMS-1:0] ecc;
  err_report_t   [         7:0] err_report;
  err_message_t                 err_message;

  // ===========================================================================
  // RECEIVE SIGNALS
  // ===========================================================================
  dllp_request_t                dllp_request;
  acknak_t                      acknak_received;
  fc_credits_t                  rx_credits;
  logic                         rx_valid;
  rx_stream_t                   rx_stream;
  rx_verdict_t                  rx_verdict;

  localparam int unsigned ARRIVALS = lrc_receive_pkg::ARRIVALS;

  cpl_lookup_t               [         2:0] cpl_lookup;
  cpl_match_t                [         2:0] cpl_match;
  logic                                     cpl_release_valid;
  logic                                     cpl_release_ready;
  cpl_release_t                             cpl_release;
  pair_read_t                               cpl_ring_read;
  pair_data_t                               cpl_ring_data;
  ring_ptr_t                                cpl_ring_free_ptr;
  line_read_t                               posted_ring_read;
  logic                                     posted_ring_read_ready;
  line_data_t                               posted_ring_data;
  ring_ptr_t                                posted_ring_free_ptr;
  logic                                     np_credit_return;
  logic                                     receive_empty;
  lrc_receive_pkg::arrival_t [ARRIVALS-1:0] arrival;
  lrc_receive_pkg::stamp_t   [ARRIVALS-1:0] arrival_stamp;
  logic                                     posted_head_valid;
  inbound_request_t                         posted_head;
  logic                                     posted_head_pop;
  logic                                     np_head_valid;
  inbound_request_t                         np_head;
  lrc_receive_pkg::stamp_t                  np_head_stamp;
  logic                                     np_head_pop;
  logic                                     cpl_head_valid;
  cpl_release_t                             cpl_head;
  lrc_receive_pkg::stamp_t                  cpl_head_stamp;
  logic                                     cpl_head_late;
  logic                                     cpl_head_pop;
  cpl_ahead_t                [         1:0] cpl_ahead;
  logic                                     order_idle;
  logic                                     write_valid;
  logic                                     write_ready;
  inbound_request_t                         write_request;
  logic                                     write_retire;
  logic                                     read_valid;
  logic                                     read_ready;
  inbound_request_t                         read_request;
  logic                                     intx_valid;
  logic                      [         7:0] intx_code;
  msi_request_t                             msi_request;
  logic                                     msi_ready;

  // ===========================================================================
  // OUTBOUND AND TRANSMIT
  // ===========================================================================
  localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags);

  logic                                                             aw_ready;
  logic                                                             w_ready;
  logic                                                             ar_ready;
  axi_resp_t                                                        tracker_resp;

  logic                                                             p_valid;
  logic                                                             p_ready;
  tlp_beat_t                                                        p_tlp;
  logic                                                             np_valid;
  logic                                                             np_ready;
  tlp_beat_t                                                        np_tlp;
  cfg_access_t                                                      ecam_request;
  logic                                                             ecam_ready;
  cfg_answer_t                                                      ecam_answer;

  logic                                                             rd_tag_valid;
  logic                           [             TAG_INDEX_BITS-1:0] rd_tag;
  logic                                                             np_tag_valid;
  logic                           [             TAG_INDEX_BITS-1:0] np_tag;
  logic                                                             rd_take_ready;
  logic                                                             rd_take_valid;
  logic                                                             rd_take_np;
  logic                                                             rd_take_phantom;
  lrc_outbound_pkg::tag_info_t                                      rd_take_info;
  logic                                                    [     8:0] rd_next_pieces;
  logic                                                             wr_take_valid;
  logic                                                             wr_take_discard;
  lrc_outbound_pkg::tag_info_t                                      wr_take_info;
  logic                                                             read_ticket_valid;
  logic                                                             read_ticket_ready;
  lrc_outbound_pkg::read_ticket_t                                   read_ticket;
  logic                                                             write_ticket_valid;
  logic                                                             write_ticket_ready;
  lrc_outbound_pkg::axi_id_t                                        write_ticket_id;
  logic                                                             write_done_valid;
  logic                                                             write_done_ready;
  lrc_outbound_pkg::write_done_t                                    write_done;
  logic                                                             reissue_valid;
  logic                                                             reissue_ready;
  logic                           [             TAG_INDEX_BITS-1:0] reissue_tag;
  logic                                                             outbound_busy;
  logic                           [                           31:0] write_ticket_time;
  logic                           [                            8:0] write_ticket_beats;
  logic                                                             read_abandon;
  logic                                                             park_expire;
  logic                           [                           31:0] tracker_now;
  logic                           [               TAG_INDEX_BITS:0] quarantine_count;
  logic                                                             write_stalled;

  logic                                                             np_sent_valid;
  logic                           [                   TAG_BITS-1:0] np_sent_tag;
  logic                                                             np_cancel_valid;
  logic                           [                   TAG_BITS-1:0] np_cancel_tag;
  logic                           [               CFG.num_tags-1:0] tag_expired;

  logic                                                             cpl_request_valid;
  logic                                                             cpl_request_ready;
  cpl_request_t                                                     cpl_request;
  logic                                                             dma_cpl_valid;
  logic                                                             dma_cpl_ready;
  lrc_transmit_pkg::dma_cpl_t                                       dma_cpl;
  line_read_t                                                       read_buffer_read;
  line_data_t                                                       read_buffer_data;
  logic                                                             slot_release_valid;
  logic                           [lrc_transmit_pkg::SLOT_BITS-1:0] slot_release;
  fc_credits_t                                                      tx_credit_limit;
  logic                                                             tlp_valid;
  logic                                                             tlp_ready;
  tlp_beat_t                                                        tlp;
  logic                                                             transmit_empty;
  logic                                                             replay_empty;
  logic                                                             replay_retrain;

  lrc_axi_out #(
      .CFG       (CFG),
      .axi_req_t (axi_req_t),
      .axi_resp_t(axi_resp_t)
  ) u_axi_out (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .settings          (settings),
      .drain             (drain),
      .s_axi_req         (s_axi_req),
      .s_axi_resp        (tracker_resp),
      .aw_ready          (aw_ready),
      .w_ready           (w_ready),
      .ar_ready          (ar_ready),
      .p_valid           (p_valid),
      .p_ready           (p_ready),
      .p_tlp             (p_tlp),
      .np_valid          (np_valid),
      .np_ready          (np_ready),
      .np_tlp            (np_tlp),
      .cfg_request       (ecam_request),
      .cfg_ready         (ecam_ready),
      .cfg_answer        (ecam_answer),
      .err               (err_report[0]),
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
      .outbound_busy     (outbound_busy),
      .read_abandon      (read_abandon),
      .park_expire       (park_expire),
      .now               (tracker_now)
  );

  lrc_tag_tracker #(
      .CFG       (CFG),
      .axi_req_t (axi_req_t),
      .axi_resp_t(axi_resp_t)
  ) u_tag_tracker (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .settings          (settings),
      .drain             (drain),
      .s_axi_req         (s_axi_req),
      .s_axi_resp        (tracker_resp),
      .np_sent_valid     (np_sent_valid),
      .np_sent_tag       (np_sent_tag),
      .np_cancel_valid   (np_cancel_valid),
      .np_cancel_tag     (np_cancel_tag),
      .tag_expired       (tag_expired),
      .cpl_lookup        (cpl_lookup),
      .cpl_match         (cpl_match),
      .cpl_release_valid (cpl_release_valid),
      .cpl_release_ready (cpl_release_ready),
      .cpl_release       (cpl_release),
      .cpl_ahead         (cpl_ahead),
      .cpl_ring_read     (cpl_ring_read),
      .cpl_ring_data     (cpl_ring_data),
      .cpl_ring_free_ptr (cpl_ring_free_ptr),
      .outbound_answered (drain_status.outbound_answered),
      .quarantine_count  (quarantine_count),
      .write_stalled     (write_stalled),
      .err               (err_report[1]),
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
      .outbound_busy     (outbound_busy),
      .read_abandon      (read_abandon),
      .park_expire       (park_expire),
      .now               (tracker_now)
  );

  always_comb begin
    s_axi_resp = tracker_resp;
    s_axi_resp.aw_ready = aw_ready;
    s_axi_resp.w_ready = w_ready;
    s_axi_resp.ar_ready = ar_ready;
  end

  lrc_tx_tl #(
      .CFG(CFG)
  ) u_tx_tl (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .settings          (settings),
      .drain             (drain),
      .p_valid           (p_valid),
      .p_ready           (p_ready),
      .p_tlp             (p_tlp),
      .np_valid          (np_valid),
      .np_ready          (np_ready),
      .np_tlp            (np_tlp),
      .cpl_request_valid (cpl_request_valid),
      .cpl_request_ready (cpl_request_ready),
      .cpl_request       (cpl_request),
      .dma_cpl_valid     (dma_cpl_valid),
      .dma_cpl_ready     (dma_cpl_ready),
      .dma_cpl           (dma_cpl),
      .read_buffer_read  (read_buffer_read),
      .read_buffer_data  (read_buffer_data),
      .slot_release_valid(slot_release_valid),
      .slot_release      (slot_release),
      .dl_state          (dl_state),
      .tx_credit_limit   (tx_credit_limit),
      .tlp_valid         (tlp_valid),
      .tlp_ready         (tlp_ready),
      .tlp               (tlp),
      .np_sent_valid     (np_sent_valid),
      .np_sent_tag       (np_sent_tag),
      .np_cancel_valid   (np_cancel_valid),
      .np_cancel_tag     (np_cancel_tag),
      .tag_expired       (tag_expired),
      .transmit_empty    (transmit_empty),
      .err               (err_report[2]),
      .posted_data_ecc   (ecc[RAM_TX_POSTED])
  );

  // ===========================================================================
  // DATA LINK
  // ===========================================================================

  lrc_dl_tx #(
      .CFG(CFG)
  ) u_dl_tx (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .settings       (settings),
      .drain          (drain),
      .tlp_valid      (tlp_valid),
      .tlp_ready      (tlp_ready),
      .tlp            (tlp),
      .dl_state       (dl_state),
      .dllp_request   (dllp_request),
      .acknak_received(acknak_received),
      .initfc2_sent   (initfc2_sent),
      .rx_credits     (rx_credits),
      .link_tx_valid  (link_tx_valid),
      .link_tx_ready  (link_tx_ready),
      .link_tx        (link_tx),
      .retrain_request(replay_retrain),
      .replay_empty   (replay_empty),
      .err            (err_report[3]),
      .replay_ecc     (ecc[RAM_REPLAY]),
      .index_ecc      (ecc[RAM_REPLAY_INDEX])
  );

  lrc_dl_rx #(
      .CFG(CFG)
  ) u_dl_rx (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .settings       (settings),
      .drain          (drain),
      .link_rx_valid  (link_rx_valid),
      .link_rx        (link_rx),
      .link_up        (link_up),
      .initfc2_sent   (initfc2_sent),
      .dl_state       (dl_state),
      .dllp_request   (dllp_request),
      .acknak_received(acknak_received),
      .tx_credit_limit(tx_credit_limit),
      .rx_valid       (rx_valid),
      .rx_stream      (rx_stream),
      .rx_verdict     (rx_verdict),
      .cpl_lookup     (cpl_lookup),
      .err            (err_report[4])
  );

  // ===========================================================================
  // RECEIVE AND INBOUND
  // ===========================================================================

  lrc_rx_tl #(
      .CFG(CFG)
  ) u_rx_tl (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .settings              (settings),
      .drain                 (drain),
      .rx_valid              (rx_valid),
      .rx_stream             (rx_stream),
      .rx_verdict            (rx_verdict),
      .cpl_match             (cpl_match),
      .posted_ring_read      (posted_ring_read),
      .posted_ring_read_ready(posted_ring_read_ready),
      .posted_ring_data      (posted_ring_data),
      .posted_ring_free_ptr  (posted_ring_free_ptr),
      .cpl_ring_read         (cpl_ring_read),
      .cpl_ring_data         (cpl_ring_data),
      .cpl_ring_free_ptr     (cpl_ring_free_ptr),
      .cpl_request_valid     (cpl_request_valid),
      .cpl_request_ready     (cpl_request_ready),
      .cpl_request           (cpl_request),
      .np_credit_return      (np_credit_return),
      .rx_credits            (rx_credits),
      .err                   (err_report[5]),
      .err_message           (err_message),
      .receive_empty         (receive_empty),
      .posted_ring_ecc       (ecc[RAM_POSTED_RING]),
      .cpl_ring_ecc          (ecc[RAM_CPL_RING]),
      .arrival               (arrival),
      .arrival_stamp         (arrival_stamp),
      .posted_head_valid     (posted_head_valid),
      .posted_head           (posted_head),
      .posted_head_pop       (posted_head_pop),
      .np_head_valid         (np_head_valid),
      .np_head               (np_head),
      .np_head_stamp         (np_head_stamp),
      .np_head_pop           (np_head_pop),
      .cpl_head_valid        (cpl_head_valid),
      .cpl_head              (cpl_head),
      .cpl_head_stamp        (cpl_head_stamp),
      .cpl_head_late         (cpl_head_late),
      .cpl_head_pop          (cpl_head_pop),
      .cpl_ahead             (cpl_ahead),
      .order_idle            (order_idle)
  );

  lrc_order #(
      .CFG(CFG)
  ) u_order (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .settings         (settings),
      .drain            (drain),
      .write_valid      (write_valid),
      .write_ready      (write_ready),
      .write_request    (write_request),
      .write_retire     (write_retire),
      .read_valid       (read_valid),
      .read_ready       (read_ready),
      .read_request     (read_request),
      .cpl_release_valid(cpl_release_valid),
      .cpl_release_ready(cpl_release_ready),
      .cpl_release      (cpl_release),
      .intx_valid       (intx_valid),
      .intx_code        (intx_code),
      .arrival          (arrival),
      .arrival_stamp    (arrival_stamp),
      .posted_head_valid(posted_head_valid),
      .posted_head      (posted_head),
      .posted_head_pop  (posted_head_pop),
      .np_head_valid    (np_head_valid),
      .np_head          (np_head),
      .np_head_stamp    (np_head_stamp),
      .np_head_pop      (np_head_pop),
      .cpl_head_valid   (cpl_head_valid),
      .cpl_head         (cpl_head),
      .cpl_head_stamp   (cpl_head_stamp),
      .cpl_head_late    (cpl_head_late),
      .cpl_head_pop     (cpl_head_pop),
      .order_idle       (order_idle)
  );

  lrc_axi_in #(
      .CFG       (CFG),
      .axi_req_t (axi_req_t),
      .axi_resp_t(axi_resp_t)
  ) u_axi_in (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .settings              (settings),
      .drain                 (drain),
      .m_axi_req             (m_axi_req),
      .m_axi_resp            (m_axi_resp),
      .write_valid           (write_valid),
      .write_ready           (write_ready),
      .write_request         (write_request),
      .write_retire          (write_retire),
      .read_valid            (read_valid),
      .read_ready            (read_ready),
      .read_request          (read_request),
      .np_credit_return      (np_credit_return),
      .posted_ring_read      (posted_ring_read),
      .posted_ring_read_ready(posted_ring_read_ready),
      .posted_ring_data      (posted_ring_data),
      .posted_ring_free_ptr  (posted_ring_free_ptr),
      .msi_request           (msi_request),
      .msi_ready             (msi_ready),
      .dma_cpl_valid         (dma_cpl_valid),
      .dma_cpl_ready         (dma_cpl_ready),
      .dma_cpl               (dma_cpl),
      .read_buffer_read      (read_buffer_read),
      .read_buffer_data      (read_buffer_data),
      .slot_release_valid    (slot_release_valid),
      .slot_release          (slot_release),
      .manager_idle          (drain_status.manager_idle),
      .err                   (err_report[6]),
      .read_buffer_ecc       (ecc[RAM_READ_BUFFER])
  );

  assign drain_status.transmit_empty = transmit_empty && replay_empty;
  assign drain_status.receive_empty  = receive_empty && order_idle;

  // ===========================================================================
  // CONFIGURATION, REGISTERS AND ERRORS
  // ===========================================================================
  cfg_access_t                        apb_cfg_request;
  logic                               apb_cfg_ready;
  cfg_answer_t                        apb_cfg_answer;
  settings_t                          cfg_settings;
  cfg_access_t                        vsec_request;
  logic                        [31:0] vsec_rdata;
  lrc_ctrl_pkg::err_control_t         err_control;
  lrc_ctrl_pkg::err_detected_t        err_detected;
  logic                               err_interrupt;
  logic                               cfg_retrain;
  logic                               cfg_link_disable;

  lrc_cfg #(
      .CFG(CFG)
  ) u_cfg (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .ecam_request        (ecam_request),
      .ecam_ready          (ecam_ready),
      .ecam_answer         (ecam_answer),
      .intx_valid          (intx_valid),
      .intx_code           (intx_code),
      .link_up             (link_up),
      .link_state          (link_state),
      .dl_state            (dl_state),
      .link_retrain_req    (cfg_retrain),
      .link_hot_reset_req  (link_hot_reset_req),
      .link_control_disable(cfg_link_disable),
      .intx                (intx),
      .msi_request         (msi_request),
      .msi_ready           (msi_ready),
      .apb_request         (apb_cfg_request),
      .apb_ready           (apb_cfg_ready),
      .apb_answer          (apb_cfg_answer),
      .cfg_settings        (cfg_settings),
      .vsec_request        (vsec_request),
      .vsec_rdata          (vsec_rdata),
      .err_control         (err_control),
      .err_detected        (err_detected),
      .err_interrupt       (err_interrupt)
  );

  lrc_regs #(
      .CFG       (CFG),
      .apb_req_t (apb_req_t),
      .apb_resp_t(apb_resp_t)
  ) u_regs (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .apb_req     (apb_req),
      .apb_resp    (apb_resp),
      .link_up     (link_up),
      .link_state  (link_state),
      .dl_state    (dl_state),
      .ecc         (ecc),
      .settings    (settings),
      .cfg_request (apb_cfg_request),
      .cfg_ready   (apb_cfg_ready),
      .cfg_answer  (apb_cfg_answer),
      .cfg_settings(cfg_settings),
      .ecc_report  (err_report[7])
  );

  lrc_err #(
      .CFG          (CFG),
      .NUM_REPORTERS(8)
  ) u_err (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .settings        (settings),
      .report          (err_report),
      .err_message     (err_message),
      .drain_status    (drain_status),
      .link_up         (link_up),
      .link_state      (link_state),
      .drain           (drain),
      .link_disable_req(link_disable_req),
      .err_cor         (err_cor),
      .err_nonfatal    (err_nonfatal),
      .err_fatal       (err_fatal),
      .vsec_request    (vsec_request),
      .vsec_rdata      (vsec_rdata),
      .err_control     (err_control),
      .err_detected    (err_detected),
      .err_interrupt   (err_interrupt),
      .cfg_link_disable(cfg_link_disable),
      .hot_reset_req   (link_hot_reset_req),
      .write_stalled   (write_stalled),
      .quarantine_count(16'(quarantine_count))
  );

  assign link_retrain_req = cfg_retrain || replay_retrain;

  // ===========================================================================
  // ASSERTIONS
  // ===========================================================================
`ifndef SYNTHESIS
  logic reset_seen;

  lrc_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(core_rst_n),
      .seen (reset_seen)
  );

  // Outbound subordinate
  assert property (@(posedge clk) disable iff (!core_rst_n || !reset_seen)
      s_axi_resp.b_valid && !s_axi_req.b_ready |=> s_axi_resp.b_valid && $stable(
      s_axi_resp.b
  ));
  assert property (@(posedge clk) disable iff (!core_rst_n || !reset_seen)
      s_axi_resp.r_valid && !s_axi_req.r_ready |=> s_axi_resp.r_valid && $stable(
      s_axi_resp.r
  ));

  // Inbound manager
  assert property (@(posedge clk) disable iff (!core_rst_n || !reset_seen)
      m_axi_req.aw_valid && !m_axi_resp.aw_ready |=> m_axi_req.aw_valid && $stable(
      m_axi_req.aw
  ));
  assert property (@(posedge clk) disable iff (!core_rst_n || !reset_seen)
      m_axi_req.w_valid && !m_axi_resp.w_ready |=> m_axi_req.w_valid && $stable(
      m_axi_req.w
  ));
  assert property (@(posedge clk) disable iff (!core_rst_n || !reset_seen)
      m_axi_req.ar_valid && !m_axi_resp.ar_ready |=> m_axi_req.ar_valid && $stable(
      m_axi_req.ar
  ));

  // Link transmit
  assert property (@(posedge clk) disable iff (!core_rst_n || !reset_seen)
      link_tx_valid && !link_tx_ready |=> link_tx_valid && $stable(
      link_tx
  ));

  // Nothing accepted in reset
  assert property (@(posedge clk) disable iff (!reset_seen)
      !core_rst_n |-> !s_axi_resp.aw_ready && !s_axi_resp.w_ready && !s_axi_resp.ar_ready
                      && !apb_resp.pready && !link_tx_valid);
`endif

endmodule
