// Error collection: status, masks, severities, header log, error lines and the drain.
module lrc_err
  import lrc_pkg::*;
  import lrc_ctrl_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Kept for the common unit parameter list, no size here depends on it.
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned NUM_REPORTERS = 8
) (
    input  logic                              clk,
    // verilator lint_off SYNCASYNCNET
    // Every flop resets asynchronously, the reset-hold assertion samples rst_n.
    input  logic                              rst_n,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // Only the requester ID is read, as the source of the root port's own errors.
    input  settings_t                         settings,
    // verilator lint_on UNUSEDSIGNAL
    input  err_report_t   [NUM_REPORTERS-1:0] report,
    input  err_message_t                      err_message,
    // verilator lint_off UNUSEDSIGNAL
    // The drain waits for outbound answers and an idle manager only, queues
    // empty themselves at link_reset.
    input  drain_status_t                     drain_status,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                              link_up,
    input  link_state_e                       link_state,
    output drain_t                            drain,
    output logic                              link_disable_req,
    output logic                              err_cor,
    output logic                              err_nonfatal,
    output logic                              err_fatal,
    // vendor capability access and controls from lrc_cfg
    input  cfg_access_t                       vsec_request,
    output logic          [             31:0] vsec_rdata,
    input  err_control_t                      err_control,
    output err_detected_t                     err_detected,
    output logic                              err_interrupt,
    input  logic                              cfg_link_disable,
    input  logic                              hot_reset_req,
    input  logic                              write_stalled,     // AW deadline before its data left
    input  logic          [             15:0] quarantine_count   // tags held after a timeout
);

  localparam int unsigned COUNT_BITS = $clog2(NUM_REPORTERS + 1);
  localparam err_set_t CORRECTABLE = err_set_t'(18'h0003F);
  localparam err_set_t SEVERITY_RESET = err_set_t'(18'h262C0);
  localparam logic [31:0] CAP_HEADER = 32'h0001_000B;
  localparam logic [31:0] VSEC_HEADER = 32'h0441_0001;
  localparam logic [15:0] STORM_THRESHOLD_RESET = 16'd8;
  localparam logic [31:0] STORM_WINDOW_RESET = 32'h0001_0000;

  // vendor capability DW indices
  localparam logic [9:0] DW_CAP = 10'h040;
  localparam logic [9:0] DW_HEADER = 10'h041;
  localparam logic [9:0] DW_STATUS = 10'h042;
  localparam logic [9:0] DW_MASK = 10'h043;
  localparam logic [9:0] DW_SEVERITY = 10'h044;
  localparam logic [9:0] DW_FIRST = 10'h045;
  localparam logic [9:0] DW_LOG0 = 10'h046;
  localparam logic [9:0] DW_LOG1 = 10'h047;
  localparam logic [9:0] DW_LOG2 = 10'h048;
  localparam logic [9:0] DW_LOG3 = 10'h049;
  localparam logic [9:0] DW_ROOT_COMMAND = 10'h04A;
  localparam logic [9:0] DW_ROOT_STATUS = 10'h04B;
  localparam logic [9:0] DW_SOURCE = 10'h04C;
  localparam logic [9:0] DW_CONTAIN_STATUS = 10'h04D;
  localparam logic [9:0] DW_CONTAIN_CONTROL = 10'h04E;
  localparam logic [9:0] DW_STORM_THRESHOLD = 10'h04F;
  localparam logic [9:0] DW_STORM_WINDOW = 10'h050;

  // root error status bits
  localparam int unsigned RS_COR = 0;
  localparam int unsigned RS_MULTI_COR = 1;
  localparam int unsigned RS_UNCOR = 2;
  localparam int unsigned RS_MULTI_UNCOR = 3;
  localparam int unsigned RS_FIRST_FATAL = 4;
  localparam int unsigned RS_NONFATAL = 5;
  localparam int unsigned RS_FATAL = 6;

  typedef enum logic [2:0] {
    ST_RESET_HOLD = 3'd0,  // after rst_n, until the LTSSM reports link down
    ST_RUN        = 3'd1,
    ST_DRAIN      = 3'd2,  // link down outside containment
    ST_CONTAIN    = 3'd3,
    ST_LINK_RESET = 3'd4   // one cycle of drain.link_reset
  } drain_state_e;

  // REGISTER ACCESS DECODE
  logic [31:0] write_mask;

  assign write_mask = {
    {8{vsec_request.byte_enable[3]}},
    {8{vsec_request.byte_enable[2]}},
    {8{vsec_request.byte_enable[1]}},
    {8{vsec_request.byte_enable[0]}}
  };

  function automatic logic [31:0] written(input logic [9:0] index);
    return (vsec_request.valid && vsec_request.write && vsec_request.dw_index == index) ?
        (vsec_request.wdata & write_mask) : 32'h0;
  endfunction

  function automatic logic is_write(input logic [9:0] index);
    return vsec_request.valid && vsec_request.write && vsec_request.dw_index == index &&
        (vsec_request.byte_enable != 4'b0000);
  endfunction

  // INPUT REGISTERS
  // Link Disable from configuration space is registered too, so that no path
  // runs from that port to link_disable_req.
  err_report_t  [NUM_REPORTERS-1:0] report_q;
  err_message_t                     message_q;
  logic                             cfg_link_disable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q           <= '0;
      message_q          <= '0;
      cfg_link_disable_q <= 1'b0;
    end else begin
      report_q           <= report;
      message_q          <= err_message;
      cfg_link_disable_q <= cfg_link_disable;
    end
  end

  // DRAIN AS SEEN BY THE UNITS
  // Every unit registers the drain at its input, so its status flags answer
  // the drain only from the second cycle on. drain_before counts the cycles
  // the drain has been up, drain_after those since it fell, each up to two.
  logic [1:0] drain_before;
  logic [1:0] drain_after;
  logic       drain_settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_before <= '0;
      drain_after  <= '0;
    end else begin
      drain_before <= drain.drain ? {drain_before[0], 1'b1} : 2'b00;
      drain_after  <= drain.drain ? 2'b11 : {drain_after[0], 1'b0};
    end
  end

  assign drain_settled = drain_before[1];

  // ERROR CONTROL REGISTERS
  err_set_t       status;
  err_set_t       mask;
  err_set_t       severity;
  logic     [2:0] root_command;

  // CLASSIFICATION
  err_set_t       reported;
  err_set_t       unmasked;
  err_set_t       reportable;
  logic           own_cor;
  logic           own_nonfatal;
  logic           own_fatal;
  logic           fatal_trigger;

  // SURPRISE DOWN
  // A fall of link_up that no disable or hot reset asked for. A request is
  // remembered until the link is up again, because the LTSSM may report the
  // fall after software has cleared the request.
  logic           link_up_q;
  logic           down_requested;
  logic           surprise_down;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_requested <= 1'b0;
      surprise_down  <= 1'b0;
    end else begin
      surprise_down <= link_up_q && !link_up && !down_requested && !link_disable_req
          && !hot_reset_req;
      if (link_disable_req || hot_reset_req) down_requested <= 1'b1;
      else if (!link_up_q && link_up) down_requested <= 1'b0;
    end
  end

  // Surprise down joins the reporters as the last source, without a header
  err_report_t [NUM_REPORTERS:0] source;

  always_comb begin
    source[NUM_REPORTERS-1:0]                    = report_q;
    source[NUM_REPORTERS]                        = '0;
    source[NUM_REPORTERS].set[ERR_SURPRISE_DOWN] = surprise_down;
  end

  always_comb begin
    reported = '0;
    for (int r = 0; r <= NUM_REPORTERS; r++) reported |= source[r].set;
  end

  assign unmasked = reported & ~mask;
  assign reportable = err_control.ur_report ? unmasked :
      (unmasked & ~(err_set_t'(1) << ERR_UNSUPPORTED));
  assign own_cor = err_control.cor_report && |(reportable & CORRECTABLE);
  assign own_nonfatal = (err_control.nonfatal_report || err_control.command_serr) &&
      |(reportable & ~CORRECTABLE & ~severity);
  assign own_fatal = (err_control.fatal_report || err_control.command_serr) &&
      |(reportable & ~CORRECTABLE & severity);
  assign fatal_trigger = |(unmasked & ~CORRECTABLE & severity);

  // Device Status counts every detected error, masked or not
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_detected <= '0;
    end else begin
      err_detected.cor         <= |(reported & CORRECTABLE);
      err_detected.nonfatal    <= |(reported & ~CORRECTABLE & ~severity);
      err_detected.fatal       <= |(reported & ~CORRECTABLE & severity);
      err_detected.unsupported <= reported[ERR_UNSUPPORTED];
    end
  end

  // FIRST ERROR CANDIDATE
  // Per reporter the logged kind wins when it is an unmasked uncorrectable
  // error, otherwise the lowest such kind without a header. The lowest
  // reporter index wins across reporters.
  logic      candidate_valid;
  err_kind_e candidate_kind;
  logic      candidate_has_header;
  hdr_wire_t candidate_header;

  always_comb begin
    candidate_valid      = 1'b0;
    candidate_kind       = ERR_BAD_TLP;
    candidate_has_header = 1'b0;
    candidate_header     = '0;
    for (int r = NUM_REPORTERS; r >= 0; r--) begin
      err_set_t  eligible;
      logic      found;
      err_kind_e lowest;
      eligible = source[r].set & ~mask & ~CORRECTABLE;
      found    = 1'b0;
      lowest   = ERR_BAD_TLP;
      for (int k = NUM_ERR_KINDS - 1; k >= 0; k--) begin
        if (eligible[k]) begin
          found  = 1'b1;
          lowest = err_kind_e'(k);
        end
      end
      if (source[r].log_valid && eligible[source[r].log_kind]) begin
        candidate_valid      = 1'b1;
        candidate_kind       = source[r].log_kind;
        candidate_has_header = 1'b1;
        candidate_header     = source[r].log_hdr;
      end else if (found) begin
        candidate_valid      = 1'b1;
        candidate_kind       = lowest;
        candidate_has_header = 1'b0;
        candidate_header     = '0;
      end
    end
  end

  // STATUS, MASK, SEVERITY, FIRST ERROR, HEADER LOG
  logic      first_valid;
  err_kind_e first_kind;
  logic      header_valid;
  hdr_wire_t header_log;
  err_set_t  status_clear;
  logic      rearm;

  assign status_clear = err_set_t'(written(DW_STATUS));
  assign rearm = first_valid && status_clear[first_kind];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status       <= '0;
      mask         <= '0;
      severity     <= SEVERITY_RESET;
      root_command <= '0;
      first_valid  <= 1'b0;
      first_kind   <= ERR_BAD_TLP;
      header_valid <= 1'b0;
      header_log   <= '0;
    end else begin
      status <= (status & ~status_clear) | reported;
      if (is_write(DW_MASK))
        mask <= (mask & ~err_set_t'(write_mask)) | err_set_t'(written(DW_MASK));
      if (is_write(DW_SEVERITY))
        severity <= ((severity & ~err_set_t'(write_mask)) | err_set_t'(written(
            DW_SEVERITY
        ))) & ~CORRECTABLE;
      if (is_write(DW_ROOT_COMMAND) && vsec_request.byte_enable[0])
        root_command <= vsec_request.wdata[2:0];
      if ((!first_valid || rearm) && candidate_valid) begin
        first_valid  <= 1'b1;
        first_kind   <= candidate_kind;
        header_valid <= candidate_has_header;
        if (candidate_has_header) header_log <= candidate_header;
      end else if (rearm) begin
        first_valid  <= 1'b0;
        header_valid <= 1'b0;
      end
    end
  end

  // ROOT ERROR STATUS AND SOURCE IDS
  logic [ 6:0] root_status;
  logic [ 6:0] root_clear;
  logic [ 6:0] root_after_clear;
  logic [15:0] source_cor;
  logic [15:0] source_uncor;
  logic        message_cor;
  logic        message_nonfatal;
  logic        message_fatal;
  logic        cor_event;
  logic        uncor_event;

  assign message_cor      = message_q.valid && message_q.severity == MSG_SEV_COR;
  assign message_nonfatal = message_q.valid && message_q.severity == MSG_SEV_NONFATAL;
  assign message_fatal    = message_q.valid && message_q.severity == MSG_SEV_FATAL;
  assign cor_event        = own_cor || message_cor;
  assign uncor_event      = own_nonfatal || own_fatal || message_nonfatal || message_fatal;
  assign root_clear       = 7'(written(DW_ROOT_STATUS));
  assign root_after_clear = root_status & ~root_clear;

  // The root port's own errors count as messages from its own ID. When both
  // arrive in one cycle the own error is logged first and the message sets
  // the multiple bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_status  <= '0;
      source_cor   <= '0;
      source_uncor <= '0;
    end else begin
      root_status <= root_after_clear;
      if (cor_event) begin
        if (root_after_clear[RS_COR] || (own_cor && message_cor)) root_status[RS_MULTI_COR] <= 1'b1;
        if (!root_after_clear[RS_COR]) begin
          root_status[RS_COR] <= 1'b1;
          source_cor <= own_cor ? settings.requester_id : message_q.source_id;
        end
      end
      if (uncor_event) begin
        if (root_after_clear[RS_UNCOR] || ((own_nonfatal || own_fatal) &&
                                           (message_nonfatal || message_fatal)))
          root_status[RS_MULTI_UNCOR] <= 1'b1;
        if (!root_after_clear[RS_UNCOR]) begin
          root_status[RS_UNCOR] <= 1'b1;
          root_status[RS_FIRST_FATAL] <= (own_nonfatal || own_fatal) ? own_fatal : message_fatal;
          source_uncor <= (own_nonfatal || own_fatal) ? settings.requester_id : message_q.source_id;
        end
      end
      if (own_nonfatal || message_nonfatal) root_status[RS_NONFATAL] <= 1'b1;
      if (own_fatal || message_fatal) root_status[RS_FATAL] <= 1'b1;
    end
  end

  // ERROR LINES AND INTERRUPT
  assign err_cor = root_status[RS_COR] && err_control.serr_cor;
  assign err_nonfatal = root_status[RS_NONFATAL] && err_control.serr_nonfatal;
  assign err_fatal = root_status[RS_FATAL] && err_control.serr_fatal;
  assign err_interrupt = (root_status[RS_COR] && root_command[0]) ||
      (root_status[RS_NONFATAL] && root_command[1]) || (root_status[RS_FATAL] && root_command[2]);

  // TIMEOUT STORM
  // The window opens at the first completion timeout and closes window
  // cycles later, so a storm is threshold timeouts within that span.
  logic [          15:0] storm_threshold;
  logic [          31:0] storm_window;
  logic [          15:0] storm_count;
  logic [          31:0] storm_timer;
  logic [COUNT_BITS-1:0] timeouts;
  logic [          16:0] storm_sum;
  logic                  storm_trigger;
  logic [          15:0] threshold_written;

  assign threshold_written = 16'(written(DW_STORM_THRESHOLD));

  always_comb begin
    timeouts = '0;
    for (int r = 0; r < NUM_REPORTERS; r++) begin
      timeouts += COUNT_BITS'(report_q[r].set[ERR_CPL_TIMEOUT]);
    end
  end

  // Tags held in quarantine count against the same threshold, because each
  // one is a timeout whose completion has still not arrived. Only the crossing
  // outside a drain triggers, because the drain itself leaves answered tags in
  // quarantine until link_reset. The units register the drain, so the tracker
  // clears its count up to two cycles after link_reset, and the crossing is
  // ignored for as long.
  logic quarantine_full;
  logic quarantine_full_q;

  assign quarantine_full = storm_threshold != 16'd0 && !drain.drain && drain_after == '0 &&
      quarantine_count >= storm_threshold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quarantine_full_q <= 1'b0;
    else quarantine_full_q <= quarantine_full;
  end

  assign storm_sum = {1'b0, storm_count} + 17'(timeouts);
  assign storm_trigger = storm_threshold != 16'd0 &&
      ((timeouts != '0 && storm_sum >= {1'b0, storm_threshold}) ||
       (quarantine_full && !quarantine_full_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      storm_threshold <= STORM_THRESHOLD_RESET;
      storm_window    <= STORM_WINDOW_RESET;
      storm_count     <= '0;
      storm_timer     <= '0;
    end else begin
      if (is_write(DW_STORM_THRESHOLD))
        storm_threshold <= (storm_threshold & ~write_mask[15:0]) | threshold_written;
      if (is_write(DW_STORM_WINDOW))
        storm_window <= (storm_window & ~write_mask) | written(DW_STORM_WINDOW);
      if (storm_trigger) begin
        storm_count <= '0;
      end else if (timeouts != '0) begin
        storm_count <= storm_sum[16] ? 16'hFFFF : storm_sum[15:0];
        if (storm_count == 16'd0) storm_timer <= storm_window;
      end else if (storm_count != 16'd0) begin
        if (storm_timer == 32'd0) storm_count <= '0;
        else storm_timer <= storm_timer - 32'd1;
      end
    end
  end

  // CONTAINMENT AND DRAIN
  drain_state_e       state;
  logic               contain_active;
  logic         [4:0] contain_cause;  // deadline, software, storm, message, fatal
  logic               refused;
  logic               link_down_seen;
  logic               hold_seen;
  logic               software_trigger;
  logic               release_write;
  logic               trigger;
  logic               drain_done;
  logic               hold;

  logic         [1:0] control_written;
  logic               refused_clear;

  assign control_written = 2'(written(DW_CONTAIN_CONTROL));
  assign refused_clear = is_write(
      DW_CONTAIN_STATUS
  ) && vsec_request.byte_enable[0] && vsec_request.wdata[4];
  assign software_trigger = control_written[0];
  assign release_write = control_written[1];
  assign trigger = fatal_trigger || message_fatal || storm_trigger || software_trigger
      || write_stalled;
  assign drain_done = drain_settled && drain_status.outbound_answered &&
      drain_status.manager_idle && link_down_seen;
  assign hold = state != ST_RUN;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= ST_RESET_HOLD;
      contain_active <= 1'b0;
      contain_cause  <= '0;
      refused        <= 1'b0;
      link_down_seen <= 1'b0;
      hold_seen      <= 1'b0;
      link_up_q      <= 1'b0;
    end else begin
      link_up_q <= link_up;
      hold_seen <= hold;
      if (hold_seen && !link_up && (link_state == LINK_DOWN || link_state == LINK_DISABLED))
        link_down_seen <= 1'b1;
      if (refused_clear) refused <= 1'b0;
      if (trigger)
        contain_cause <= contain_cause | {write_stalled, software_trigger, storm_trigger,
                                          message_fatal, fatal_trigger};

      case (state)
        ST_RESET_HOLD: begin
          if (trigger) begin
            state          <= ST_CONTAIN;
            contain_active <= 1'b1;
          end else if (link_down_seen) begin
            state <= ST_RUN;
          end
        end
        ST_RUN: begin
          link_down_seen <= 1'b0;
          if (trigger) begin
            state          <= ST_CONTAIN;
            contain_active <= 1'b1;
          end else if (link_up_q && !link_up) begin
            state <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (trigger) begin
            state          <= ST_CONTAIN;
            contain_active <= 1'b1;
          end else if (drain_done) begin
            state <= ST_LINK_RESET;
          end
        end
        ST_CONTAIN: begin
          if (release_write) begin
            if (drain_done && !trigger) state <= ST_LINK_RESET;
            else refused <= 1'b1;
          end
        end
        ST_LINK_RESET: begin
          link_down_seen <= 1'b0;
          if (trigger) begin
            state          <= ST_CONTAIN;
            contain_active <= 1'b1;
          end else begin
            state          <= ST_RUN;
            contain_active <= 1'b0;
            contain_cause  <= '0;
          end
        end
        default: state <= ST_RESET_HOLD;
      endcase
    end
  end

  assign drain.contain    = contain_active;
  assign drain.drain      = state == ST_DRAIN || state == ST_CONTAIN || state == ST_LINK_RESET;
  assign drain.link_reset = state == ST_LINK_RESET;
  assign link_disable_req = hold || cfg_link_disable_q;

  // READ DATA
  logic [31:0] read_value;
  logic [31:0] contain_status;

  always_comb begin
    contain_status       = '0;
    contain_status[0]    = contain_active;
    contain_status[1]    = drain.drain;
    contain_status[2]    = link_down_seen;
    contain_status[3]    = drain_done;
    contain_status[4]    = refused;
    contain_status[12:8] = contain_cause;
  end

  always_comb begin
    read_value = '0;
    case (vsec_request.dw_index)
      DW_CAP: read_value = CAP_HEADER;
      DW_HEADER: read_value = VSEC_HEADER;
      DW_STATUS: read_value = 32'(status);
      DW_MASK: read_value = 32'(mask);
      DW_SEVERITY: read_value = 32'(severity);
      DW_FIRST: read_value = {22'h0, header_valid, first_valid, 3'b000, first_kind};
      DW_LOG0: read_value = dw_swap(header_log[31:0]);
      DW_LOG1: read_value = dw_swap(header_log[63:32]);
      DW_LOG2: read_value = dw_swap(header_log[95:64]);
      DW_LOG3: read_value = dw_swap(header_log[127:96]);
      DW_ROOT_COMMAND: read_value = {29'h0, root_command};
      DW_ROOT_STATUS: read_value = {25'h0, root_status};
      DW_SOURCE: read_value = {source_uncor, source_cor};
      DW_CONTAIN_STATUS: read_value = contain_status;
      DW_STORM_THRESHOLD: read_value = {16'h0, storm_threshold};
      DW_STORM_WINDOW: read_value = storm_window;
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vsec_rdata <= '0;
    else if (vsec_request.valid) vsec_rdata <= read_value;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic reset_seen;

  lrc_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen)
  );

  a_link_reset_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) drain.link_reset |-> $past(
      drain_settled && drain_status.outbound_answered && drain_status.manager_idle && link_down_seen
  ));
  a_link_reset_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      drain.link_reset |=> !drain.link_reset);
  a_disable_during_drain :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      drain.drain |-> link_disable_req);
  a_contain_drains :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      drain.contain |-> drain.drain);
  a_reset_hold :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> link_disable_req);
`endif

endmodule
