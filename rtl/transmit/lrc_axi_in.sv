// Inbound AXI bridge: posted writes from the posted ring, device reads into the read buffer.
module lrc_axi_in
  import lrc_pkg::*;
  import lrc_transmit_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    parameter type axi_req_t = lrc_pkg::axi_req_t,
    parameter type axi_resp_t = lrc_pkg::axi_resp_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // shared structs: other units use the remaining fields
    input  settings_t                        settings,
    input  drain_t                           drain,
    // verilator lint_on UNUSEDSIGNAL
    // AXI manager
    output axi_req_t                         m_axi_req,
    // verilator lint_off UNUSEDSIGNAL
    // IDs are always our own
    input  axi_resp_t                        m_axi_resp,
    // verilator lint_on UNUSEDSIGNAL
    // posted writes released in order by lrc_order, retired in the same order
    input  logic                             write_valid,
    output logic                             write_ready,
    input  inbound_request_t                 write_request,
    output logic                             write_retire,
    // device reads released by lrc_order
    input  logic                             read_valid,
    output logic                             read_ready,
    // verilator lint_off UNUSEDSIGNAL
    // a read needs neither ring position nor flags
    input  inbound_request_t                 read_request,
    // verilator lint_on UNUSEDSIGNAL
    output logic                             np_credit_return,        // a read was accepted
    // posted ring read, the ring sits in lrc_rx_tl
    output line_read_t                       posted_ring_read,
    input  logic                             posted_ring_read_ready,
    input  line_data_t                       posted_ring_data,
    output ring_ptr_t                        posted_ring_free_ptr,
    // the root port's own MSI
    input  msi_request_t                     msi_request,
    output logic                             msi_ready,
    // DMA read completions to lrc_tx_tl, data read from the read buffer
    output logic                             dma_cpl_valid,
    input  logic                             dma_cpl_ready,
    output dma_cpl_t                         dma_cpl,
    input  line_read_t                       read_buffer_read,
    output line_data_t                       read_buffer_data,
    input  logic                             slot_release_valid,
    input  logic             [SLOT_BITS-1:0] slot_release,
    // status
    output logic                             manager_idle,
    output err_report_t                      err,
    output ecc_event_t                       read_buffer_ecc
);

  // ===========================================================================
  // DRAIN REGISTER
  // ===========================================================================
  // The drain is registered here first, so that no path runs from the port
  // through the unit to the ready outputs. It acts a cycle after lrc_err
  // raises it, as it does in every other unit. The write and read blocks
  // hold their own copies of this register.
  // verilator lint_off UNUSEDSIGNAL
  // here only the completion stage reads it
  drain_t drain_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else begin
      drain_q <= drain;
    end
  end

  // ===========================================================================
  // POSTED WRITES
  // ===========================================================================
  logic             aw_valid;
  axi_ax_t          aw;
  logic             w_valid;
  axi_w_t           w;
  logic             write_idle;
  logic             data_idle;
  logic             ring_uncorrectable;  // registered in the data block
  logic             issue_ready;
  logic             writes_pending;
  logic             job_msi;
  logic      [31:0] job_msi_data;
  logic      [ 8:0] job_first_line;
  logic      [ 6:0] job_lines;
  logic      [ 6:0] job_beats;
  dw_index_t        job_start_lane;
  dw_index_t        job_end_lane;
  logic      [ 4:0] job_offset;
  logic             job_lookahead;
  logic             job_single;
  logic      [ 3:0] job_first_be;
  logic      [ 3:0] job_last_be;
  logic             read_job_ready;
  logic             format_job_ready;
  logic             poisoned;
  logic             b_own;
  hdr_wire_t        b_header;
  logic             refused_valid;

  assign refused_valid = m_axi_resp.b_valid &&
                         (m_axi_resp.b.resp == AXI_RESP_SLVERR || m_axi_resp.b.resp == AXI_RESP_DECERR);

  lrc_axi_in_write #(
      .CFG(CFG)
  ) u_write (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .strict_posted         (settings.strict_posted),
      .drain                 (drain),
      .write_valid           (write_valid),
      .write_ready           (write_ready),
      .write_request         (write_request),
      .write_retire          (write_retire),
      .msi_request           (msi_request),
      .msi_ready             (msi_ready),
      .posted_ring_free_ptr  (posted_ring_free_ptr),
      .issue_ready           (issue_ready),
      .writes_pending        (writes_pending),
      .job_msi               (job_msi),
      .job_msi_data          (job_msi_data),
      .job_first_line        (job_first_line),
      .job_lines             (job_lines),
      .job_beats             (job_beats),
      .job_start_lane        (job_start_lane),
      .job_end_lane          (job_end_lane),
      .job_offset            (job_offset),
      .job_lookahead         (job_lookahead),
      .job_single            (job_single),
      .job_first_be          (job_first_be),
      .job_last_be           (job_last_be),
      .read_job_ready        (read_job_ready),
      .format_job_ready      (format_job_ready),
      .poisoned              (poisoned),
      .aw_valid              (aw_valid),
      .aw_ready              (m_axi_resp.aw_ready),
      .aw                    (aw),
      .b_valid               (m_axi_resp.b_valid),
      .b_own                 (b_own),
      .b_header              (b_header),
      .idle                  (write_idle)
  );

  lrc_axi_in_data #(
      .CFG(CFG)
  ) u_data (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .strict_posted         (settings.strict_posted),
      .drain                 (drain),
      .issue_ready           (issue_ready),
      .writes_pending        (writes_pending),
      .aw_valid              (aw_valid),
      .aw_ready              (m_axi_resp.aw_ready),
      .job_msi               (job_msi),
      .job_msi_data          (job_msi_data),
      .job_first_line        (job_first_line),
      .job_lines             (job_lines),
      .job_beats             (job_beats),
      .job_start_lane        (job_start_lane),
      .job_end_lane          (job_end_lane),
      .job_offset            (job_offset),
      .job_lookahead         (job_lookahead),
      .job_single            (job_single),
      .job_first_be          (job_first_be),
      .job_last_be           (job_last_be),
      .read_job_ready        (read_job_ready),
      .format_job_ready      (format_job_ready),
      .posted_ring_read      (posted_ring_read),
      .posted_ring_read_ready(posted_ring_read_ready),
      .posted_ring_data      (posted_ring_data),
      .w_valid               (w_valid),
      .w_ready               (m_axi_resp.w_ready),
      .w                     (w),
      .poisoned              (poisoned),
      .idle                  (data_idle),
      .uncorrectable         (ring_uncorrectable)
  );

  // ===========================================================================
  // DEVICE READS
  // ===========================================================================
  logic                       ar_valid;
  axi_ax_t                    ar;
  logic                       r_open;
  logic                       r_discard;
  logic                       r_bank;
  logic                       r_ready;
  logic                       piece_valid;
  logic                       piece_pop;
  dma_piece_t                 piece;
  logic                       piece_error;
  hdr_wire_t                  piece_header;
  logic                       drop_valid;
  logic       [SLOT_BITS-1:0] drop_slot;
  logic                       read_idle;
  logic                       cpl_idle;
  hdr_wire_t                  abort_header;

  lrc_axi_in_read #(
      .CFG(CFG)
  ) u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .drain           (drain),
      .inject          (settings.ecc_inject[RAM_READ_BUFFER]),
      .read_valid      (read_valid),
      .read_ready      (read_ready),
      .read_request    (read_request),
      .np_credit_return(np_credit_return),
      .ar_valid        (ar_valid),
      .ar_ready        (m_axi_resp.ar_ready),
      .ar              (ar),
      .r_valid         (m_axi_resp.r_valid),
      .r_open          (r_open),
      .r_discard       (r_discard),
      .r_bank          (r_bank),
      .r_ready         (r_ready),
      .r_last          (m_axi_resp.r.last),
      .r_resp          (m_axi_resp.r.resp),
      .r_data          (m_axi_resp.r.data),
      .piece_valid     (piece_valid),
      .piece_pop       (piece_pop),
      .piece           (piece),
      .piece_error     (piece_error),
      .piece_header    (piece_header),
      .buffer_read     (read_buffer_read),
      .buffer_data     (read_buffer_data),
      .buffer_ecc      (read_buffer_ecc),
      .release_valid   (slot_release_valid),
      .release_slot    (slot_release),
      .drop_valid      (drop_valid),
      .drop_slot       (drop_slot),
      .idle            (read_idle)
  );

  lrc_axi_in_cpl u_cpl (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (drain_q.drain || drain_q.link_reset),
      .max_payload (settings.max_payload),
      .completer_id(settings.requester_id),
      .piece_valid (piece_valid),
      .piece_pop   (piece_pop),
      .piece       (piece),
      .piece_error (piece_error),
      .piece_header(piece_header),
      .drop_valid  (drop_valid),
      .drop_slot   (drop_slot),
      .cpl_valid   (dma_cpl_valid),
      .cpl_ready   (dma_cpl_ready),
      .cpl         (dma_cpl),
      .cpl_header  (abort_header),
      .idle        (cpl_idle)
  );

  // ===========================================================================
  // AXI MANAGER
  // ===========================================================================
  logic running;  // BREADY stays low in reset

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  always_comb begin
    m_axi_req          = '0;
    m_axi_req.aw       = aw;
    m_axi_req.aw_valid = aw_valid;
    m_axi_req.w        = w;
    m_axi_req.w_valid  = w_valid;
    m_axi_req.b_ready  = running;
    m_axi_req.ar       = ar;
    m_axi_req.ar_valid = ar_valid;
    m_axi_req.r_ready  = r_ready;
  end

  // RREADY waits a cycle while lrc_tx_tl reads the bank of the next beat
  assign r_ready = r_discard ||
                   (r_open && !(read_buffer_read.valid && read_buffer_read.line[0] == r_bank));

  // An own MSI on offer counts as outstanding, so that the link reset cannot drop it
  assign manager_idle = write_idle && data_idle && !msi_request.valid && read_idle;

  // ===========================================================================
  // ERRORS
  // ===========================================================================
  // A refused write and a CA completion log the header of their request, and
  // the write goes first when both come in one cycle. The own MSI has none.
  logic        read_abort;
  logic        write_logged;
  err_report_t err_q;

  assign read_abort   = dma_cpl_valid && dma_cpl_ready && dma_cpl.hdr.cpl_status == CPL_CA;
  assign write_logged = refused_valid && !b_own;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else begin
      err_q                          <= '0;
      err_q.set[ERR_COMPLETER_ABORT] <= refused_valid || read_abort;
      err_q.log_valid                <= write_logged || read_abort;
      err_q.log_kind                 <= ERR_COMPLETER_ABORT;
      err_q.log_hdr                  <= write_logged ? b_header : abort_header;
    end
  end

  // the data block registers the ring ECC report
  always_comb begin
    err                            = err_q;
    err.set[ERR_UNCORRECTABLE_INT] = ring_uncorrectable;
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

  logic [15:0] bursts_owed;  // AW accepted minus W bursts finished

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_owed <= '0;
    end else if (drain_q.link_reset) begin
      bursts_owed <= '0;
    end else begin
      bursts_owed <= bursts_owed + 16'(aw_valid && m_axi_resp.aw_ready) -
                     16'(w_valid && m_axi_resp.w_ready && w.last);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !cpl_idle || !dma_cpl_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      running |-> m_axi_req.b_ready);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      bursts_owed < 16'd64 || bursts_owed > 16'hFF00);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      manager_idle |-> !aw_valid && !ar_valid);
  // the write and data blocks load every AW together
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      u_write.aw_load == u_data.aw_load);
`endif

endmodule
