// Unit testbench shell for lrc_rx_tl and lrc_order together, with flat ports for cocotb.
module lrc_receive_tb
  import lrc_pkg::*;
  import lrc_receive_pkg::*;
#(
    parameter bit REDUCED = 1'b0  // build with LRC_FORMAL_CONFIG
) (
    input  logic         clk,
    input  logic         rst_n,
    // settings and drain
    input  logic [  2:0] max_payload,
    input  logic         bus_master_enable,
    input  logic         ecrc_check_enable,
    input  logic         ido_request_enable,
    input  logic         ido_completion_enable,
    input  logic [ 15:0] requester_id,
    input  logic [ 31:0] bridge_mem_base,
    input  logic [ 31:0] bridge_mem_limit,
    input  logic [ 63:0] bridge_pref_base,
    input  logic [ 63:0] bridge_pref_limit,
    input  logic [ 63:0] msi_base,
    input  logic [ 63:0] msi_limit,
    input  logic         drain_drain,
    input  logic         drain_link_reset,
    // receive stream
    input  logic         rx_valid,
    input  logic [511:0] rx_data,
    input  logic [ 15:0] rx_tlp_dw,
    input  logic [  1:0] rx_start,
    input  logic [  3:0] rx_start_dw0,
    input  logic [  3:0] rx_start_dw1,
    input  logic [  1:0] rx_stop,
    input  logic [  3:0] rx_stop_dw0,
    input  logic [  3:0] rx_stop_dw1,
    input  logic [  1:0] verdict_valid,
    input  logic [  1:0] verdict_kind0,
    input  logic [  1:0] verdict_kind1,
    // tag tracker side
    output logic [  2:0] lookup_valid,
    output logic [ 29:0] lookup_tag,
    input  logic [  2:0] match_expected,
    input  logic         cpl_release_ready,
    output logic         cpl_release_valid,
    output logic [  9:0] cpl_tag,
    output logic [ 10:0] cpl_length,
    output logic [ 13:0] cpl_ring_pos,
    output logic         cpl_ep,
    output logic [  2:0] cpl_status,
    input  logic         cpl_read_valid,
    input  logic [  8:0] cpl_read_line,
    output logic         cpl_read_ready,
    output logic         cpl_data_valid,
    output logic [511:0] cpl_data,
    input  logic [ 13:0] cpl_free_ptr,
    // inbound AXI side
    output logic         write_valid,
    input  logic         write_ready,
    output logic [ 63:0] write_address,
    output logic [ 10:0] write_length,
    output logic [ 13:0] write_ring_pos,
    output logic         write_no_write,
    output logic         write_msi,
    input  logic         write_retire,
    output logic         read_valid,
    input  logic         read_ready,
    output logic [ 63:0] read_address,
    output logic [ 10:0] read_length,
    output logic [  9:0] read_tag,
    output logic [  3:0] read_first_be,
    output logic [  3:0] read_last_be,
    input  logic         np_credit_return,
    input  logic         posted_read_valid,
    input  logic [  8:0] posted_read_line,
    output logic         posted_read_ready,
    output logic         posted_data_valid,
    output logic [511:0] posted_data,
    input  logic [ 13:0] posted_free_ptr,
    // lrc_cfg, lrc_tx_tl and lrc_err side
    output logic         intx_valid,
    output logic [  7:0] intx_code,
    output logic         cpl_request_valid,
    input  logic         cpl_request_ready,
    output logic [  9:0] cpl_request_tag,
    output logic [ 15:0] cpl_request_requester,
    output logic [ 15:0] cpl_request_completer,
    output logic [  2:0] cpl_request_status,
    output logic [  7:0] cpl_request_fmt_type,
    output logic [ 11:0] cpl_request_byte_count,
    output logic [  6:0] cpl_request_lower_address,
    output logic [  7:0] credit_p_hdr,
    output logic [ 11:0] credit_p_data,
    output logic [  7:0] credit_np_hdr,
    output logic [ 11:0] credit_np_data,
    output logic [  1:0] credit_cpl_inf,
    output logic [ 17:0] err_set,
    output logic         err_log_valid,
    output logic [  4:0] err_log_kind,
    output logic [127:0] err_log_hdr,
    output logic         err_message_valid,
    output logic [  1:0] err_message_severity,
    output logic [ 15:0] err_message_source,
    output logic         receive_empty
);

  localparam lrc_config_t CFG = REDUCED ? LRC_FORMAL_CONFIG : LRC_DEFAULT_CONFIG;

  settings_t                         settings;
  drain_t                            drain;
  rx_stream_t                        rx_stream;
  rx_verdict_t                       rx_verdict;
  logic                              stage_valid;
  rx_stream_t                        stage_stream;
  rx_verdict_t                       stage_verdict;
  cpl_lookup_t      [           2:0] cpl_lookup;
  cpl_match_t       [           2:0] cpl_match;
  line_read_t                        posted_ring_read;
  line_data_t                        posted_ring_data;
  pair_read_t                   cpl_ring_read;
  pair_data_t                   cpl_ring_data;
  cpl_request_t                      cpl_request;
  fc_credits_t                       rx_credits;
  err_report_t                       err;
  err_message_t                      err_message;
  ecc_event_t                        posted_ring_ecc;
  ecc_event_t                        cpl_ring_ecc;
  arrival_t         [ARRIVALS-1:0]   arrival;
  stamp_t           [ARRIVALS-1:0]   arrival_stamp;
  logic                              posted_head_valid;
  inbound_request_t                  posted_head;
  logic                              posted_head_pop;
  logic                              np_head_valid;
  inbound_request_t                  np_head;
  stamp_t                            np_head_stamp;
  logic                              np_head_pop;
  logic                              cpl_head_valid;
  cpl_release_t                      cpl_head;
  stamp_t                            cpl_head_stamp;
  logic                              cpl_head_late;
  logic                              cpl_head_pop;
  logic                              order_idle;
  inbound_request_t                  write_request;
  inbound_request_t                  read_request;
  cpl_release_t                      cpl_release;

  // INPUTS
  always_comb begin
    settings = '0;
    settings.max_payload = max_payload;
    settings.bus_master_enable = bus_master_enable;
    settings.ecrc_check_enable = ecrc_check_enable;
    settings.ido_request_enable = ido_request_enable;
    settings.ido_completion_enable = ido_completion_enable;
    settings.requester_id = requester_id;
    settings.bridge_mem_base = bridge_mem_base;
    settings.bridge_mem_limit = bridge_mem_limit;
    settings.bridge_pref_base = bridge_pref_base;
    settings.bridge_pref_limit = bridge_pref_limit;
    settings.msi_base = msi_base;
    settings.msi_limit = msi_limit;
    drain = '0;
    drain.drain = drain_drain;
    drain.link_reset = drain_link_reset;
    rx_stream.data = rx_data;
    rx_stream.tlp_dw = rx_tlp_dw;
    rx_stream.start = rx_start;
    rx_stream.start_dw[0] = rx_start_dw0;
    rx_stream.start_dw[1] = rx_start_dw1;
    rx_stream.stop = rx_stop;
    rx_stream.stop_dw[0] = rx_stop_dw0;
    rx_stream.stop_dw[1] = rx_stop_dw1;
    rx_verdict.valid = verdict_valid;
    rx_verdict.kind[0] = verdict_e'(verdict_kind0);
    rx_verdict.kind[1] = verdict_e'(verdict_kind1);
    for (int slot = 0; slot < 3; slot++) begin
      cpl_match[slot] = '{valid: 1'b1, expected: match_expected[slot], last: 1'b1};
    end
    posted_ring_read = '{valid: posted_read_valid, line: posted_read_line};
    cpl_ring_read = '{valid: cpl_read_valid, line: cpl_read_line, second: 1'b0};
  end

  // OUTPUTS
  always_comb begin
    for (int slot = 0; slot < 3; slot++) begin
      lookup_valid[slot] = cpl_lookup[slot].valid;
      lookup_tag[10*slot+:10] = cpl_lookup[slot].tag;
    end
    cpl_tag = cpl_release.hdr.tag;
    cpl_length = hdr_has_data(cpl_release.hdr.fmt_type) ? hdr_length_dw(cpl_release.hdr.length) : '0;
    cpl_ring_pos = cpl_release.ring_pos;
    cpl_ep = cpl_release.hdr.ep;
    cpl_status = cpl_release.hdr.cpl_status;
    cpl_read_ready = 1'b1;
    cpl_data_valid = cpl_ring_data.valid;
    cpl_data = cpl_ring_data.data[0];
    write_address = write_request.hdr.address;
    write_length = hdr_length_dw(write_request.hdr.length);
    write_ring_pos = write_request.ring_pos;
    write_no_write = write_request.no_write;
    write_msi = write_request.msi;
    read_address = read_request.hdr.address;
    read_length = hdr_length_dw(read_request.hdr.length);
    read_tag = read_request.hdr.tag;
    read_first_be = read_request.hdr.first_be;
    read_last_be = read_request.hdr.last_be;
    posted_data_valid = posted_ring_data.valid;
    posted_data = posted_ring_data.data;
    cpl_request_tag = cpl_request.hdr.tag;
    cpl_request_requester = cpl_request.hdr.requester_id;
    cpl_request_completer = cpl_request.hdr.completer_id;
    cpl_request_status = cpl_request.hdr.cpl_status;
    cpl_request_fmt_type = cpl_request.hdr.fmt_type;
    cpl_request_byte_count = cpl_request.hdr.byte_count;
    cpl_request_lower_address = cpl_request.hdr.lower_address;
    credit_p_hdr = rx_credits.p.hdr;
    credit_p_data = rx_credits.p.data;
    credit_np_hdr = rx_credits.np.hdr;
    credit_np_data = rx_credits.np.data;
    credit_cpl_inf = {rx_credits.cpl.hdr_inf, rx_credits.cpl.data_inf};
    err_set = err.set;
    err_log_valid = err.log_valid;
    err_log_kind = err.log_kind;
    err_log_hdr = err.log_hdr;
    err_message_valid = err_message.valid;
    err_message_severity = err_message.severity;
    err_message_source = err_message.source_id;
  end

  // Completion lookups are formed a beat ahead, as in lrc_dl_rx, whose check
  // stage is stood in for by one register.
  lrc_rx_lookup u_lookup (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (drain_link_reset),
      .rx_valid  (rx_valid),
      .rx_stream (rx_stream),
      .cpl_lookup(cpl_lookup)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= rx_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_stream  <= rx_stream;
    stage_verdict <= rx_verdict;
  end

  lrc_rx_tl #(
      .CFG(CFG)
  ) u_rx_tl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .settings              (settings),
      .drain                 (drain),
      .rx_valid              (stage_valid),
      .rx_stream             (stage_stream),
      .rx_verdict            (stage_verdict),
      .cpl_match             (cpl_match),
      .posted_ring_read      (posted_ring_read),
      .posted_ring_read_ready(posted_read_ready),
      .posted_ring_data      (posted_ring_data),
      .posted_ring_free_ptr  (posted_free_ptr),
      .cpl_ring_read         (cpl_ring_read),
      .cpl_ring_data         (cpl_ring_data),
      .cpl_ring_free_ptr     (cpl_free_ptr),
      .cpl_request_valid     (cpl_request_valid),
      .cpl_request_ready     (cpl_request_ready),
      .cpl_request           (cpl_request),
      .np_credit_return      (np_credit_return),
      .rx_credits            (rx_credits),
      .err                   (err),
      .err_message           (err_message),
      .receive_empty         (receive_empty),
      .posted_ring_ecc       (posted_ring_ecc),
      .cpl_ring_ecc          (cpl_ring_ecc),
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
      .cpl_ahead             (),
      .order_idle            (order_idle)
  );

  lrc_order #(
      .CFG(CFG)
  ) u_order (
      .clk              (clk),
      .rst_n            (rst_n),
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

endmodule
