// Register block: APB decode, bridge registers and the configuration space view.
module lrc_regs
  import lrc_pkg::*;
  import lrc_ctrl_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Kept for the common unit parameter list, no size here depends on it.
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    // verilator lint_on UNUSEDPARAM
    parameter type apb_req_t = lrc_pkg::apb_req_t,
    parameter type apb_resp_t = lrc_pkg::apb_resp_t
) (
    input  logic                       clk,
    // verilator lint_off SYNCASYNCNET
    // Every flop resets asynchronously, the reset assertion samples rst_n.
    input  logic                       rst_n,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // Registers are DW wide, so PADDR[1:0] and PPROT are not decoded.
    input  apb_req_t                   apb_req,
    // verilator lint_on UNUSEDSIGNAL
    output apb_resp_t                  apb_resp,
    input  logic                       link_up,
    input  link_state_e                link_state,
    input  dl_state_e                  dl_state,
    input  ecc_event_t  [NUM_RAMS-1:0] ecc,
    output settings_t                  settings,
    // configuration space and containment access through lrc_cfg
    output cfg_access_t                cfg_request,
    input  logic                       cfg_ready,
    input  cfg_answer_t                cfg_answer,
    input  settings_t                  cfg_settings,
    // ECC events as internal errors, to lrc_err
    output err_report_t                ecc_report
);

  localparam int unsigned ADDRESS_BITS = 16;
  localparam logic [31:0] ID_VALUE = 32'h4C52_0100;
  localparam logic [7:0] CRS_RETRY_RESET = 8'd8;
  localparam logic [31:0] CPL_TIMEOUT_MIN = 32'd1024;  // cycles, nonzero values below it are raised
  localparam logic [31:0] CPL_TIMEOUT_MAX = 32'h7FFF_FFFF;  // larger values are lowered

  // bridge register offsets
  localparam logic [15:0] CFG_LIMIT = 16'h1000;
  localparam logic [15:0] OFS_ID = 16'h1000;
  localparam logic [15:0] OFS_CONTROL = 16'h1004;
  localparam logic [15:0] OFS_CPL_TIMEOUT = 16'h1008;
  localparam logic [15:0] OFS_CRS_RETRY = 16'h100C;
  localparam logic [15:0] OFS_REPLAY_TIMER = 16'h1010;
  localparam logic [15:0] OFS_ACKNAK_LATENCY = 16'h1014;
  localparam logic [15:0] OFS_UPDATEFC_PERIOD = 16'h1018;
  localparam logic [15:0] OFS_LINK_STATUS = 16'h101C;
  localparam logic [15:0] OFS_MSI_BASE_LO = 16'h1020;
  localparam logic [15:0] OFS_MSI_BASE_HI = 16'h1024;
  localparam logic [15:0] OFS_MSI_LIMIT_LO = 16'h1028;
  localparam logic [15:0] OFS_MSI_LIMIT_HI = 16'h102C;
  localparam logic [15:0] OFS_CONTAIN_FIRST = 16'h1040;
  localparam logic [15:0] OFS_CONTAIN_LAST = 16'h104C;
  localparam logic [15:0] OFS_ECC_STATUS = 16'h1080;
  localparam logic [15:0] OFS_ECC_INJECT = 16'h10C0;
  localparam logic [15:0] OFS_WINDOW = 16'h1100;

  // window register slots
  localparam logic [2:0] WIN_CTRL = 3'd0;
  localparam logic [2:0] WIN_BASE_LO = 3'd1;
  localparam logic [2:0] WIN_BASE_HI = 3'd2;
  localparam logic [2:0] WIN_LIMIT_LO = 3'd3;
  localparam logic [2:0] WIN_LIMIT_HI = 3'd4;
  localparam logic [2:0] WIN_TARGET_LO = 3'd5;
  localparam logic [2:0] WIN_TARGET_HI = 3'd6;

  typedef enum logic [2:0] {
    APB_IDLE     = 3'd0,
    APB_CFG_SEND = 3'd1,
    APB_CFG_WAIT = 3'd2,
    APB_DECODE   = 3'd3,
    APB_RESPOND  = 3'd4
  } apb_state_e;

  // APB REQUEST
  logic       [15:0] access_offset;
  logic              access_in_range;
  logic              access_phase;
  logic              in_cfg;
  logic              in_contain;
  logic       [15:0] offset;
  logic              address_in_range;
  logic              request_write;
  logic       [31:0] request_wdata;
  logic       [ 3:0] request_strobe;

  apb_state_e        state;

  assign access_offset = {apb_req.paddr[ADDRESS_BITS-1:2], 2'b00};
  assign access_in_range = $bits(
      apb_req.paddr
  ) <= ADDRESS_BITS || (apb_req.paddr >> ADDRESS_BITS) == 0;
  assign access_phase = state == APB_IDLE && apb_req.psel && apb_req.penable;
  assign in_cfg = access_in_range && access_offset < CFG_LIMIT;
  assign in_contain = access_in_range && access_offset >= OFS_CONTAIN_FIRST &&
      access_offset <= OFS_CONTAIN_LAST;

  // Bridge registers are decoded and written from this copy one cycle after
  // the access phase starts, because the inputs arrive half a cycle late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset           <= '0;
      address_in_range <= 1'b0;
      request_write    <= 1'b0;
      request_wdata    <= '0;
      request_strobe   <= '0;
    end else if (access_phase) begin
      offset           <= access_offset;
      address_in_range <= access_in_range;
      request_write    <= apb_req.pwrite;
      request_wdata    <= apb_req.pwdata;
      request_strobe   <= apb_req.pstrb;
    end
  end

  // APB DECODE
  logic        is_ecc_status;
  logic        is_ecc_inject;
  logic        is_window;
  logic [ 2:0] ram_index;
  logic [ 2:0] window_index;
  logic [ 2:0] window_slot;
  logic        hit;
  logic [31:0] strobe_mask;
  logic        bridge_write;
  logic [31:0] stored_value;
  logic [31:0] read_value;
  logic [31:0] write_data;

  assign ram_index = offset[4:2];
  assign is_ecc_status = offset[15:5] == OFS_ECC_STATUS[15:5] && ram_index < 3'(NUM_RAMS);
  assign is_ecc_inject = offset[15:5] == OFS_ECC_INJECT[15:5] && ram_index < 3'(NUM_RAMS);
  assign window_index = offset[7:5];
  assign window_slot = offset[4:2];
  assign is_window = offset[15:8] == OFS_WINDOW[15:8] && window_slot != 3'd7;
  assign strobe_mask = {
    {8{request_strobe[3]}}, {8{request_strobe[2]}}, {8{request_strobe[1]}}, {8{request_strobe[0]}}
  };

  always_comb begin
    case (offset)
      OFS_ID, OFS_CONTROL, OFS_CPL_TIMEOUT, OFS_CRS_RETRY, OFS_REPLAY_TIMER, OFS_ACKNAK_LATENCY,
      OFS_UPDATEFC_PERIOD, OFS_LINK_STATUS, OFS_MSI_BASE_LO, OFS_MSI_BASE_HI, OFS_MSI_LIMIT_LO,
      OFS_MSI_LIMIT_HI:
      hit = 1'b1;
      default: hit = is_ecc_status || is_ecc_inject || is_window;
    endcase
    hit = hit && address_in_range;
  end

  assign bridge_write = state == APB_DECODE && request_write && hit;
  assign write_data   = (stored_value & ~strobe_mask) | (request_wdata & strobe_mask);

  function automatic logic writes(input logic [15:0] register_offset);
    return bridge_write && offset == register_offset;
  endfunction

  function automatic logic writes_window(input logic [2:0] window, input logic [2:0] slot);
    return bridge_write && is_window && window_index == window && window_slot == slot;
  endfunction

  // BRIDGE REGISTERS
  logic [  1:0] control;  // ECRC check, strict posted
  logic [ 31:0] cpl_timeout;
  logic [  7:0] crs_retry;
  logic [ 15:0] replay_timer;
  logic [ 15:0] acknak_latency;
  logic [ 15:0] updatefc_period;
  logic [63:12] msi_base;
  logic [63:12] msi_limit;
  logic [ 31:0] cpl_timeout_write;

  // A 256-beat write could not meet its answer bound below the floor, and
  // deadlines are compared by the sign of a 32-bit difference above the ceiling
  always_comb begin
    cpl_timeout_write = write_data;
    if (write_data != '0 && write_data < CPL_TIMEOUT_MIN) cpl_timeout_write = CPL_TIMEOUT_MIN;
    if (write_data > CPL_TIMEOUT_MAX) cpl_timeout_write = CPL_TIMEOUT_MAX;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control         <= '0;
      cpl_timeout     <= '0;
      crs_retry       <= CRS_RETRY_RESET;
      replay_timer    <= '0;
      acknak_latency  <= '0;
      updatefc_period <= '0;
      msi_base        <= '1;
      msi_limit       <= '0;
    end else begin
      if (writes(OFS_CONTROL)) control <= write_data[1:0];
      if (writes(OFS_CPL_TIMEOUT)) cpl_timeout <= cpl_timeout_write;
      if (writes(OFS_CRS_RETRY)) crs_retry <= write_data[7:0];
      if (writes(OFS_REPLAY_TIMER)) replay_timer <= write_data[15:0];
      if (writes(OFS_ACKNAK_LATENCY)) acknak_latency <= write_data[15:0];
      if (writes(OFS_UPDATEFC_PERIOD)) updatefc_period <= write_data[15:0];
      if (writes(OFS_MSI_BASE_LO)) msi_base[31:12] <= write_data[31:12];
      if (writes(OFS_MSI_BASE_HI)) msi_base[63:32] <= write_data;
      if (writes(OFS_MSI_LIMIT_LO)) msi_limit[31:12] <= write_data[31:12];
      if (writes(OFS_MSI_LIMIT_HI)) msi_limit[63:32] <= write_data;
    end
  end

  // OUTBOUND WINDOWS
  logic [NUM_WINDOWS-1:0]        window_enable;
  logic [NUM_WINDOWS-1:0][  1:0] window_kind;
  logic [NUM_WINDOWS-1:0][63:12] window_base;
  logic [NUM_WINDOWS-1:0][63:12] window_limit;
  logic [NUM_WINDOWS-1:0][63:12] window_target;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_enable <= '0;
      window_kind   <= '0;
      window_base   <= '0;
      window_limit  <= '0;
      window_target <= '0;
    end else begin
      for (int n = 0; n < NUM_WINDOWS; n++) begin
        if (writes_window(3'(n), WIN_CTRL)) begin
          window_enable[n] <= write_data[0];
          window_kind[n]   <= write_data[5:4];
        end
        if (writes_window(3'(n), WIN_BASE_LO)) window_base[n][31:12] <= write_data[31:12];
        if (writes_window(3'(n), WIN_BASE_HI)) window_base[n][63:32] <= write_data;
        if (writes_window(3'(n), WIN_LIMIT_LO)) window_limit[n][31:12] <= write_data[31:12];
        if (writes_window(3'(n), WIN_LIMIT_HI)) window_limit[n][63:32] <= write_data;
        if (writes_window(3'(n), WIN_TARGET_LO)) window_target[n][31:12] <= write_data[31:12];
        if (writes_window(3'(n), WIN_TARGET_HI)) window_target[n][63:32] <= write_data;
      end
    end
  end

  // ECC STATUS AND INJECTION
  logic        [NUM_RAMS-1:0][15:0] corrected_count;
  logic        [NUM_RAMS-1:0]       uncorrectable;
  ecc_inject_t [NUM_RAMS-1:0]       inject;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_count <= '0;
      uncorrectable   <= '0;
      inject          <= '0;
      ecc_report      <= '0;
    end else begin
      for (int ram = 0; ram < NUM_RAMS; ram++) begin
        logic status_write;
        logic inject_write;
        status_write = bridge_write && is_ecc_status && ram_index == 3'(ram);
        inject_write = bridge_write && is_ecc_inject && ram_index == 3'(ram) && request_strobe[0];
        if (status_write && |(request_wdata[15:0] & strobe_mask[15:0])) corrected_count[ram] <= '0;
        else if (ecc[ram].corrected && corrected_count[ram] != 16'hFFFF)
          corrected_count[ram] <= corrected_count[ram] + 16'd1;
        if (ecc[ram].uncorrectable) uncorrectable[ram] <= 1'b1;
        else if (status_write && request_strobe[2] && request_wdata[16]) uncorrectable[ram] <= 1'b0;
        inject[ram].single_bit <= inject_write && request_wdata[0];
        inject[ram].double_bit <= inject_write && request_wdata[1];
      end
      ecc_report <= '0;
      ecc_report.set[ERR_CORRECTED_INT]       <= |{ecc[5].corrected, ecc[4].corrected,
                                                    ecc[3].corrected, ecc[2].corrected,
                                                    ecc[1].corrected, ecc[0].corrected};
      ecc_report.set[ERR_UNCORRECTABLE_INT]   <= |{ecc[5].uncorrectable, ecc[4].uncorrectable,
                                                    ecc[3].uncorrectable, ecc[2].uncorrectable,
                                                    ecc[1].uncorrectable, ecc[0].uncorrectable};
    end
  end

  // READ MUX

  always_comb begin
    stored_value = '0;
    case (offset)
      OFS_ID: stored_value = ID_VALUE;
      OFS_CONTROL: stored_value = {30'h0, control};
      OFS_CPL_TIMEOUT: stored_value = cpl_timeout;
      OFS_CRS_RETRY: stored_value = {24'h0, crs_retry};
      OFS_REPLAY_TIMER: stored_value = {16'h0, replay_timer};
      OFS_ACKNAK_LATENCY: stored_value = {16'h0, acknak_latency};
      OFS_UPDATEFC_PERIOD: stored_value = {16'h0, updatefc_period};
      OFS_MSI_BASE_LO: stored_value = {msi_base[31:12], 12'h000};
      OFS_MSI_BASE_HI: stored_value = msi_base[63:32];
      OFS_MSI_LIMIT_LO: stored_value = {msi_limit[31:12], 12'hFFF};
      OFS_MSI_LIMIT_HI: stored_value = msi_limit[63:32];
      default: begin
        if (is_ecc_status)
          stored_value = {15'h0, uncorrectable[ram_index], corrected_count[ram_index]};
        else if (is_window) begin
          case (window_slot)
            WIN_CTRL:
            stored_value = {26'h0, window_kind[window_index], 3'b000, window_enable[window_index]};
            WIN_BASE_LO: stored_value = {window_base[window_index][31:12], 12'h000};
            WIN_BASE_HI: stored_value = window_base[window_index][63:32];
            WIN_LIMIT_LO: stored_value = {window_limit[window_index][31:12], 12'hFFF};
            WIN_LIMIT_HI: stored_value = window_limit[window_index][63:32];
            WIN_TARGET_LO: stored_value = {window_target[window_index][31:12], 12'h000};
            WIN_TARGET_HI: stored_value = window_target[window_index][63:32];
            default: stored_value = '0;
          endcase
        end
      end
    endcase
  end

  // Writes merge with the stored value alone, so that the link status inputs
  // do not reach the data pins of every bridge register.
  assign read_value = offset == OFS_LINK_STATUS ?
      {22'h0, dl_state, 2'b00, link_state, 3'b000, link_up} : stored_value;

  // APB SEQUENCE
  // The containment registers are a second view of the vendor capability,
  // so they are forwarded to the configuration space at their VSEC index.
  logic [31:0] read_data;
  logic        slave_error;
  logic [ 9:0] cfg_index;

  assign cfg_index = in_cfg ? access_offset[11:2] : VSEC_CONTAIN_STATUS_DW + 10'(access_offset[3:2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= APB_IDLE;
      read_data   <= '0;
      slave_error <= 1'b0;
      cfg_request <= '0;
    end else begin
      case (state)
        APB_IDLE: begin
          if (access_phase) begin
            if (in_cfg || in_contain) begin
              cfg_request.valid       <= 1'b1;
              cfg_request.write       <= apb_req.pwrite;
              cfg_request.dw_index    <= cfg_index;
              cfg_request.byte_enable <= apb_req.pwrite ? apb_req.pstrb : 4'b0000;
              cfg_request.wdata       <= apb_req.pwdata;
              state                   <= APB_CFG_SEND;
            end else begin
              state <= APB_DECODE;
            end
          end
        end
        APB_DECODE: begin
          read_data   <= request_write ? 32'h0 : read_value;
          slave_error <= !hit;
          state       <= APB_RESPOND;
        end
        APB_CFG_SEND: begin
          if (cfg_ready) begin
            cfg_request.valid <= 1'b0;
            state             <= APB_CFG_WAIT;
          end
        end
        APB_CFG_WAIT: begin
          if (cfg_answer.valid) begin
            read_data   <= cfg_request.write ? 32'h0 : cfg_answer.rdata;
            slave_error <= 1'b0;
            state       <= APB_RESPOND;
          end
        end
        APB_RESPOND: begin
          state <= APB_IDLE;
        end
        default: state <= APB_IDLE;
      endcase
    end
  end

  always_comb begin
    apb_resp         = '0;
    apb_resp.pready  = state == APB_RESPOND;
    apb_resp.prdata  = read_data;
    apb_resp.pslverr = state == APB_RESPOND && slave_error;
  end

  // SETTINGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings <= '0;
    end else begin
      settings <= cfg_settings;
      settings.strict_posted <= control[0];
      settings.ecrc_check_enable <= control[1];
      settings.msi_base <= {msi_base, 12'h000};
      settings.msi_limit <= {msi_limit, 12'hFFF};
      settings.cpl_timeout_cycles   <= cpl_timeout != 32'd0 ? cpl_timeout :
          cfg_settings.cpl_timeout_cycles;
      settings.crs_retry_count <= crs_retry;
      settings.replay_timer_limit <= replay_timer;
      settings.acknak_latency_limit <= acknak_latency;
      settings.updatefc_period <= updatefc_period;
      settings.ecc_inject <= inject;
      for (int n = 0; n < NUM_WINDOWS; n++) begin
        settings.window[n].enable <= window_enable[n];
        settings.window[n].kind   <= window_kind_e'(window_kind[n]);
        settings.window[n].base   <= {window_base[n], 12'h000};
        settings.window[n].limit  <= {window_limit[n], 12'hFFF};
        settings.window[n].target <= {window_target[n], 12'h000};
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic reset_seen;

  lrc_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen)
  );

  a_apb_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      apb_req.psel && apb_req.penable && !apb_resp.pready |=>
      $stable(
      apb_req.paddr
  ) && $stable(
      apb_req.pwrite
  ) && $stable(
      apb_req.pwdata
  ));
  a_apb_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(
      apb_req.penable
  ) |-> $past(
      apb_req.psel
  ) && !$past(
      apb_req.penable
  ));
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      apb_resp.pready |-> apb_req.psel && apb_req.penable);
  a_decode_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      state == APB_DECODE |-> apb_req.psel && apb_req.penable && $past(
      access_phase
  ));
  a_one_cfg_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cfg_request.valid |-> state == APB_CFG_SEND);
  a_cfg_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cfg_request.valid && !cfg_ready |=> $stable(
      cfg_request
  ));
  a_no_pready_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !apb_resp.pready);
  a_cpl_timeout_floor :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cpl_timeout == '0 || cpl_timeout >= CPL_TIMEOUT_MIN);
  a_cpl_timeout_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      settings.cpl_timeout_cycles <= CPL_TIMEOUT_MAX);
`endif

endmodule
