// Testbench wrapper of lrc_cfg, lrc_regs and lrc_err with flat ports.
module lrc_ctrl_tb
  import lrc_pkg::*;
  import lrc_ctrl_pkg::*;
#(
    parameter int unsigned NUM_REPORTERS = 3
) (
    input  logic         clk,
    input  logic         rst_n,
    // APB
    input  logic         psel,
    input  logic         penable,
    input  logic         pwrite,
    input  logic [ 15:0] paddr,
    input  logic [ 31:0] pwdata,
    input  logic [  3:0] pstrb,
    output logic [ 31:0] prdata,
    output logic         pready,
    output logic         pslverr,
    // ECAM
    input  logic         ecam_valid,
    input  logic         ecam_write,
    input  logic [  9:0] ecam_dw_index,
    input  logic [  3:0] ecam_byte_enable,
    input  logic [ 31:0] ecam_wdata,
    output logic         ecam_ready,
    output logic         ecam_answer_valid,
    output logic [ 31:0] ecam_answer_rdata,
    // INTx messages
    input  logic         intx_valid,
    input  logic [  7:0] intx_code,
    // link
    input  logic         link_up,
    input  logic [  1:0] link_state,
    input  logic [  1:0] dl_state,
    output logic         link_retrain_req,
    output logic         link_hot_reset_req,
    output logic         link_disable_req,
    // interrupts
    output logic [  3:0] intx,
    output logic         msi_valid,
    output logic [ 63:0] msi_address,
    output logic [ 31:0] msi_data,
    input  logic         msi_ready,
    output logic         err_cor,
    output logic         err_nonfatal,
    output logic         err_fatal,
    // ECC events
    input  logic [  5:0] ecc_corrected,
    input  logic [  5:0] ecc_uncorrectable,
    // error reports of two units
    input  logic [ 17:0] report0_set,
    input  logic         report0_log_valid,
    input  logic [  4:0] report0_log_kind,
    input  logic [127:0] report0_log_hdr,
    input  logic [ 17:0] report1_set,
    input  logic         report1_log_valid,
    input  logic [  4:0] report1_log_kind,
    input  logic [127:0] report1_log_hdr,
    // error messages
    input  logic         message_valid,
    input  logic [  1:0] message_severity,
    input  logic [ 15:0] message_source_id,
    // drain
    input  logic         outbound_answered,
    input  logic         manager_idle,
    input  logic [ 15:0] quarantine_count,
    output logic         drain_contain,
    output logic         drain_drain,
    output logic         drain_link_reset,
    // settings
    output logic [ 15:0] settings_requester_id,
    output logic [  7:0] settings_secondary_bus,
    output logic [  7:0] settings_subordinate_bus,
    output logic [  2:0] settings_max_payload,
    output logic [  2:0] settings_max_read_request,
    output logic         settings_mem_enable,
    output logic         settings_bus_master_enable,
    output logic         settings_ten_bit_tag_enable,
    output logic         settings_ido_request_enable,
    output logic         settings_strict_posted,
    output logic         settings_ecrc_check_enable,
    output logic [ 31:0] settings_cpl_timeout_cycles,
    output logic [  7:0] settings_crs_retry_count,
    output logic         settings_crs_visible,
    output logic [ 15:0] settings_replay_timer_limit,
    output logic [ 15:0] settings_acknak_latency_limit,
    output logic [ 15:0] settings_updatefc_period,
    output logic [ 63:0] settings_msi_base,
    output logic [ 63:0] settings_msi_limit,
    output logic [ 31:0] settings_bridge_mem_base,
    output logic [ 31:0] settings_bridge_mem_limit,
    output logic [ 11:0] settings_ecc_inject,
    output logic [  7:0] settings_window_enable,
    output logic [ 15:0] settings_window_kind,
    output logic [511:0] settings_window_base,
    output logic [511:0] settings_window_limit,
    output logic [511:0] settings_window_target
);

  apb_req_t                          apb_req;
  apb_resp_t                         apb_resp;
  cfg_access_t                       ecam_request;
  cfg_answer_t                       ecam_answer;
  cfg_access_t                       apb_cfg_request;
  logic                              apb_cfg_ready;
  cfg_answer_t                       apb_cfg_answer;
  settings_t                         cfg_settings;
  settings_t                         settings;
  cfg_access_t                       vsec_request;
  logic          [             31:0] vsec_rdata;
  err_control_t                      err_control;
  err_detected_t                     err_detected;
  logic                              err_interrupt;
  logic                              link_control_disable;
  msi_request_t                      msi_request;
  ecc_event_t    [     NUM_RAMS-1:0] ecc;
  err_report_t   [NUM_REPORTERS-1:0] report;
  err_message_t                      err_message;
  drain_status_t                     drain_status;
  drain_t                            drain;

  always_comb begin
    apb_req         = '0;
    apb_req.psel    = psel;
    apb_req.penable = penable;
    apb_req.pwrite  = pwrite;
    apb_req.paddr   = paddr;
    apb_req.pwdata  = pwdata;
    apb_req.pstrb   = pstrb;
  end

  assign prdata  = apb_resp.prdata;
  assign pready  = apb_resp.pready;
  assign pslverr = apb_resp.pslverr;

  always_comb begin
    ecam_request.valid       = ecam_valid;
    ecam_request.write       = ecam_write;
    ecam_request.dw_index    = ecam_dw_index;
    ecam_request.byte_enable = ecam_byte_enable;
    ecam_request.wdata       = ecam_wdata;
  end

  assign ecam_answer_valid = ecam_answer.valid;
  assign ecam_answer_rdata = ecam_answer.rdata;

  always_comb begin
    for (int ram = 0; ram < NUM_RAMS; ram++) begin
      ecc[ram].corrected     = ecc_corrected[ram];
      ecc[ram].uncorrectable = ecc_uncorrectable[ram];
    end
    report[1].set                  = report0_set;
    report[1].log_valid            = report0_log_valid;
    report[1].log_kind             = err_kind_e'(report0_log_kind);
    report[1].log_hdr              = report0_log_hdr;
    report[2].set                  = report1_set;
    report[2].log_valid            = report1_log_valid;
    report[2].log_kind             = err_kind_e'(report1_log_kind);
    report[2].log_hdr              = report1_log_hdr;
    err_message.valid              = message_valid;
    err_message.severity           = msg_severity_e'(message_severity);
    err_message.source_id          = message_source_id;
    drain_status                   = '0;
    drain_status.outbound_answered = outbound_answered;
    drain_status.manager_idle      = manager_idle;
  end

  lrc_cfg u_cfg (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ecam_request        (ecam_request),
      .ecam_ready          (ecam_ready),
      .ecam_answer         (ecam_answer),
      .intx_valid          (intx_valid),
      .intx_code           (intx_code),
      .link_up             (link_up),
      .link_state          (link_state_e'(link_state)),
      .dl_state            (dl_state_e'(dl_state)),
      .link_retrain_req    (link_retrain_req),
      .link_hot_reset_req  (link_hot_reset_req),
      .link_control_disable(link_control_disable),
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

  lrc_regs u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .apb_req     (apb_req),
      .apb_resp    (apb_resp),
      .link_up     (link_up),
      .link_state  (link_state_e'(link_state)),
      .dl_state    (dl_state_e'(dl_state)),
      .ecc         (ecc),
      .settings    (settings),
      .cfg_request (apb_cfg_request),
      .cfg_ready   (apb_cfg_ready),
      .cfg_answer  (apb_cfg_answer),
      .cfg_settings(cfg_settings),
      .ecc_report  (report[0])
  );

  lrc_err #(
      .NUM_REPORTERS(NUM_REPORTERS)
  ) u_err (
      .clk             (clk),
      .rst_n           (rst_n),
      .settings        (settings),
      .report          (report),
      .err_message     (err_message),
      .drain_status    (drain_status),
      .link_up         (link_up),
      .link_state      (link_state_e'(link_state)),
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
      .cfg_link_disable(link_control_disable),
      .hot_reset_req   (link_hot_reset_req),
      .write_stalled   (1'b0),
      .quarantine_count(quarantine_count)
  );

  assign msi_valid        = msi_request.valid;
  assign msi_address      = msi_request.address;
  assign msi_data         = msi_request.data;
  assign drain_contain    = drain.contain;
  assign drain_drain      = drain.drain;
  assign drain_link_reset = drain.link_reset;

  always_comb begin
    settings_requester_id         = settings.requester_id;
    settings_secondary_bus        = settings.secondary_bus;
    settings_subordinate_bus      = settings.subordinate_bus;
    settings_max_payload          = settings.max_payload;
    settings_max_read_request     = settings.max_read_request;
    settings_mem_enable           = settings.mem_enable;
    settings_bus_master_enable    = settings.bus_master_enable;
    settings_ten_bit_tag_enable   = settings.ten_bit_tag_enable;
    settings_ido_request_enable   = settings.ido_request_enable;
    settings_strict_posted        = settings.strict_posted;
    settings_ecrc_check_enable    = settings.ecrc_check_enable;
    settings_cpl_timeout_cycles   = settings.cpl_timeout_cycles;
    settings_crs_retry_count      = settings.crs_retry_count;
    settings_crs_visible = settings.crs_visible;
    settings_replay_timer_limit   = settings.replay_timer_limit;
    settings_acknak_latency_limit = settings.acknak_latency_limit;
    settings_updatefc_period      = settings.updatefc_period;
    settings_msi_base             = settings.msi_base;
    settings_msi_limit            = settings.msi_limit;
    settings_bridge_mem_base      = settings.bridge_mem_base;
    settings_bridge_mem_limit     = settings.bridge_mem_limit;
    for (int ram = 0; ram < NUM_RAMS; ram++) begin
      settings_ecc_inject[2*ram]   = settings.ecc_inject[ram].single_bit;
      settings_ecc_inject[2*ram+1] = settings.ecc_inject[ram].double_bit;
    end
    for (int n = 0; n < NUM_WINDOWS; n++) begin
      settings_window_enable[n]        = settings.window[n].enable;
      settings_window_kind[2*n+:2]     = settings.window[n].kind;
      settings_window_base[64*n+:64]   = settings.window[n].base;
      settings_window_limit[64*n+:64]  = settings.window[n].limit;
      settings_window_target[64*n+:64] = settings.window[n].target;
    end
  end

endmodule
