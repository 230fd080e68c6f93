// The root port built with the reduced configuration, with the sizes of its rules as parameters.
module lrc_lint_formal
  import lrc_pkg::*;
#(
    parameter int unsigned NUM_TAGS = LRC_FORMAL_CONFIG.num_tags,
    parameter int unsigned NP_WRITE_TAGS = LRC_FORMAL_CONFIG.np_write_tags,
    parameter int unsigned CPL_RING_BYTES = LRC_FORMAL_CONFIG.cpl_ring_bytes,
    parameter int unsigned CPL_HDR_DEPTH = LRC_FORMAL_CONFIG.cpl_hdr_depth
) (
    input  logic              clk,
    input  logic              rst_n,
    input  axi_req_t          s_axi_req,
    output axi_resp_t         s_axi_resp,
    output axi_req_t          m_axi_req,
    input  axi_resp_t         m_axi_resp,
    input  apb_req_t          apb_req,
    output apb_resp_t         apb_resp,
    output logic        [3:0] intx,
    output logic              err_cor,
    output logic              err_nonfatal,
    output logic              err_fatal,
    output logic              link_tx_valid,
    input  logic              link_tx_ready,
    output link_beat_t        link_tx,
    input  logic              link_rx_valid,
    input  link_beat_t        link_rx,
    input  logic              link_up,
    input  link_state_e       link_state,
    output logic              link_retrain_req,
    output logic              link_hot_reset_req,
    output logic              link_disable_req
);

  function automatic lrc_config_t rules_config();
    lrc_config_t cfg;
    cfg = LRC_FORMAL_CONFIG;
    cfg.num_tags = NUM_TAGS;
    cfg.np_write_tags = NP_WRITE_TAGS;
    cfg.cpl_ring_bytes = CPL_RING_BYTES;
    cfg.cpl_hdr_depth = CPL_HDR_DEPTH;
    return cfg;
  endfunction

  localparam lrc_config_t CFG = rules_config();

  lrc_top #(
      .CFG(CFG)
  ) u_top (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axi_req         (s_axi_req),
      .s_axi_resp        (s_axi_resp),
      .m_axi_req         (m_axi_req),
      .m_axi_resp        (m_axi_resp),
      .apb_req           (apb_req),
      .apb_resp          (apb_resp),
      .intx              (intx),
      .err_cor           (err_cor),
      .err_nonfatal      (err_nonfatal),
      .err_fatal         (err_fatal),
      .link_tx_valid     (link_tx_valid),
      .link_tx_ready     (link_tx_ready),
      .link_tx           (link_tx),
      .link_rx_valid     (link_rx_valid),
      .link_rx           (link_rx),
      .link_up           (link_up),
      .link_state        (link_state),
      .link_retrain_req  (link_retrain_req),
      .link_hot_reset_req(link_hot_reset_req),
      .link_disable_req  (link_disable_req)
  );

endmodule
