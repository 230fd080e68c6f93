// Configuration space: Type 1 header, PCI Express, MSI and vendor capabilities, INTx wires.
module lrc_cfg
  import lrc_pkg::*;
  import lrc_ctrl_pkg::*;
#(
    // sets Max_Payload_Size Supported only
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG
) (
    input  logic                 clk,
    // verilator lint_off SYNCASYNCNET
    // Every flop resets asynchronously, the reset assertion samples rst_n.
    input  logic                 rst_n,
    // verilator lint_on SYNCASYNCNET
    // ECAM accesses from lrc_axi_out
    input  cfg_access_t          ecam_request,
    output logic                 ecam_ready,
    output cfg_answer_t          ecam_answer,
    // INTx messages from lrc_order
    input  logic                 intx_valid,
    input  logic          [ 7:0] intx_code,
    // link
    input  logic                 link_up,
    input  link_state_e          link_state,
    input  dl_state_e            dl_state,
    output logic                 link_retrain_req,
    output logic                 link_hot_reset_req,
    output logic                 link_control_disable,
    // interrupts
    output logic          [ 3:0] intx,
    output msi_request_t         msi_request,
    input  logic                 msi_ready,
    // APB path from lrc_regs
    input  cfg_access_t          apb_request,
    output logic                 apb_ready,
    output cfg_answer_t          apb_answer,
    // settings held here, merged by lrc_regs
    output settings_t            cfg_settings,
    // vendor capability and error reporting in lrc_err
    output cfg_access_t          vsec_request,
    input  logic          [31:0] vsec_rdata,
    output err_control_t         err_control,
    input  err_detected_t        err_detected,
    input  logic                 err_interrupt
);

  // IDENTITY AND FIXED VALUES
  localparam logic [31:0] ID_VALUE = 32'h0002_1234;
  localparam logic [31:0] CLASS_VALUE = 32'h0604_0000;
  localparam logic [7:0] HEADER_TYPE = 8'h01;
  localparam logic [7:0] CAP_POINTER = 8'h40;
  localparam logic [7:0] INTERRUPT_PIN = 8'h01;
  localparam logic [31:0] PM_CAP_VALUE = 32'h0003_4801;
  localparam logic [31:0] PCIE_CAP_VALUE = 32'h0042_8410;
  // Max_Payload_Size Supported is the largest payload that the posted data
  // credits cover, 4096 bytes in the default configuration.
  localparam logic [31:0] DEVICE_CAP_VALUE = 32'h0000_8FE0 | 32'(cfg_max_payload_code(CFG));
  localparam logic [31:0] LINK_CAP_VALUE = 32'h0018_0085;
  localparam logic [15:0] ROOT_CAP_VALUE = 16'h0001;
  localparam logic [31:0] DEVICE_CAP2_VALUE = 32'h0003_0017;
  localparam logic [31:0] LINK_CAP2_VALUE = 32'h0000_003E;
  localparam logic [15:0] MSI_CONTROL_FIXED = 16'h0080;  // 64-bit capable
  localparam logic [7:0] MSI_CAP_ID = 8'h05;
  localparam logic [3:0] LINK_SPEED_32GT = 4'd5;
  localparam logic [5:0] LINK_WIDTH_X8 = 6'd8;

  // writable bits of the wider control registers
  localparam logic [15:0] DEVCTL_RESET = 16'h2810;
  localparam logic [15:0] DEVCTL_WRITABLE = 16'h7FFF;
  localparam logic [15:0] LINKCTL_WRITABLE = 16'hCFD3;
  localparam logic [15:0] DEVCTL2_WRITABLE = 16'h131F;
  localparam logic [15:0] LINKCTL2_WRITABLE = 16'h003F;
  localparam int unsigned LINKCTL_RETRAIN_BIT = 5;
  localparam int unsigned LINKCTL_DISABLE_BIT = 4;

  // DW indices
  localparam logic [9:0] DW_ID = 10'h000;
  localparam logic [9:0] DW_COMMAND = 10'h001;
  localparam logic [9:0] DW_CLASS = 10'h002;
  localparam logic [9:0] DW_HEADER = 10'h003;
  localparam logic [9:0] DW_BUS = 10'h006;
  localparam logic [9:0] DW_IO = 10'h007;
  localparam logic [9:0] DW_MEM = 10'h008;
  localparam logic [9:0] DW_PREF = 10'h009;
  localparam logic [9:0] DW_PREF_BASE_UPPER = 10'h00A;
  localparam logic [9:0] DW_PREF_LIMIT_UPPER = 10'h00B;
  localparam logic [9:0] DW_IO_UPPER = 10'h00C;
  localparam logic [9:0] DW_CAP_PTR = 10'h00D;
  localparam logic [9:0] DW_BRIDGE = 10'h00F;
  localparam logic [9:0] DW_PM_CAP = 10'h010;
  localparam logic [9:0] DW_PM_CONTROL = 10'h011;
  localparam logic [9:0] DW_PCIE_CAP = 10'h012;
  localparam logic [9:0] DW_DEVICE_CAP = 10'h013;
  localparam logic [9:0] DW_DEVICE_CONTROL = 10'h014;
  localparam logic [9:0] DW_LINK_CAP = 10'h015;
  localparam logic [9:0] DW_LINK_CONTROL = 10'h016;
  localparam logic [9:0] DW_ROOT_CONTROL = 10'h019;
  localparam logic [9:0] DW_DEVICE_CAP2 = 10'h01B;
  localparam logic [9:0] DW_DEVICE_CONTROL2 = 10'h01C;
  localparam logic [9:0] DW_LINK_CAP2 = 10'h01D;
  localparam logic [9:0] DW_LINK_CONTROL2 = 10'h01E;
  localparam logic [9:0] DW_MSI_CAP = 10'h021;
  localparam logic [9:0] DW_MSI_ADDRESS_LO = 10'h022;
  localparam logic [9:0] DW_MSI_ADDRESS_HI = 10'h023;
  localparam logic [9:0] DW_MSI_DATA = 10'h024;

  // completion timeout in cycles of 533 MHz
  localparam logic [31:0] CTO_DEFAULT = 32'd5_330_000;
  localparam logic [31:0] CTO_75US = 32'd39_975;
  localparam logic [31:0] CTO_5MS = 32'd2_665_000;
  localparam logic [31:0] CTO_30MS = 32'd15_990_000;
  localparam logic [31:0] CTO_100MS = 32'd53_300_000;
  localparam logic [31:0] CTO_500MS = 32'd266_500_000;
  localparam logic [31:0] CTO_2S = 32'd1_066_000_000;
  // Deadlines are compared by the sign of a 32-bit difference, so Timeout
  // Disable selects the longest timeout that compare can tell from the past.
  localparam logic [31:0] CTO_DISABLED = 32'h7FFF_FFFF;

  // ACCESS ARBITRATION
  logic        active;
  cfg_access_t access;
  logic        take_apb;
  logic        take_ecam;
  logic        take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  // APB goes first when both arrive in one cycle
  assign apb_ready  = active;
  assign ecam_ready = active && !apb_request.valid;
  assign take_apb   = active && apb_request.valid;
  assign take_ecam  = active && ecam_request.valid && !apb_request.valid;
  assign take       = take_apb || take_ecam;
  assign access     = take_apb ? apb_request : ecam_request;

  logic write;
  logic in_vsec;
  assign write   = take && access.write;
  assign in_vsec = access.dw_index >= VSEC_FIRST_DW;

  function automatic logic wr(input logic [9:0] index, input logic [1:0] byte_lane);
    return write && access.dw_index == index && access.byte_enable[byte_lane];
  endfunction

  function automatic logic [15:0] merge16(input logic [15:0] old, input logic [15:0] data,
                                          input logic [1:0] enable, input logic [15:0] writable);
    logic [15:0] mask;
    mask = {{8{enable[1]}}, {8{enable[0]}}} & writable;
    return (old & ~mask) | (data & mask);
  endfunction

  // HEADER REGISTERS
  logic        io_enable;
  logic        mem_enable;
  logic        bus_master_enable;
  logic        parity_response;
  logic        serr_enable;
  logic        intx_disable;
  logic [ 7:0] cache_line_size;
  logic [ 7:0] primary_bus;
  logic [ 7:0] secondary_bus;
  logic [ 7:0] subordinate_bus;
  logic [ 3:0] io_base;  // address [15:12]
  logic [ 3:0] io_limit;
  logic [11:0] mem_base;  // address [31:20]
  logic [11:0] mem_limit;
  logic [11:0] pref_base;
  logic [11:0] pref_limit;
  logic [31:0] pref_base_upper;
  logic [31:0] pref_limit_upper;
  logic [15:0] io_base_upper;
  logic [15:0] io_limit_upper;
  logic [ 7:0] interrupt_line;
  logic        bridge_parity_response;
  logic        bridge_serr_enable;
  logic        secondary_bus_reset;
  logic [ 1:0] power_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_enable              <= 1'b0;
      mem_enable             <= 1'b0;
      bus_master_enable      <= 1'b0;
      parity_response        <= 1'b0;
      serr_enable            <= 1'b0;
      intx_disable           <= 1'b0;
      cache_line_size        <= '0;
      primary_bus            <= '0;
      secondary_bus          <= '0;
      subordinate_bus        <= '0;
      io_base                <= '0;
      io_limit               <= '0;
      mem_base               <= '0;
      mem_limit              <= '0;
      pref_base              <= '0;
      pref_limit             <= '0;
      pref_base_upper        <= '0;
      pref_limit_upper       <= '0;
      io_base_upper          <= '0;
      io_limit_upper         <= '0;
      interrupt_line         <= '0;
      bridge_parity_response <= 1'b0;
      bridge_serr_enable     <= 1'b0;
      secondary_bus_reset    <= 1'b0;
      power_state            <= '0;
    end else begin
      if (wr(DW_COMMAND, 0)) begin
        io_enable         <= access.wdata[0];
        mem_enable        <= access.wdata[1];
        bus_master_enable <= access.wdata[2];
        parity_response   <= access.wdata[6];
      end
      if (wr(DW_COMMAND, 1)) begin
        serr_enable  <= access.wdata[8];
        intx_disable <= access.wdata[10];
      end
      if (wr(DW_HEADER, 0)) cache_line_size <= access.wdata[7:0];
      if (wr(DW_BUS, 0)) primary_bus <= access.wdata[7:0];
      if (wr(DW_BUS, 1)) secondary_bus <= access.wdata[15:8];
      if (wr(DW_BUS, 2)) subordinate_bus <= access.wdata[23:16];
      if (wr(DW_IO, 0)) io_base <= access.wdata[7:4];
      if (wr(DW_IO, 1)) io_limit <= access.wdata[15:12];
      if (wr(DW_MEM, 0)) mem_base[3:0] <= access.wdata[7:4];
      if (wr(DW_MEM, 1)) mem_base[11:4] <= access.wdata[15:8];
      if (wr(DW_MEM, 2)) mem_limit[3:0] <= access.wdata[23:20];
      if (wr(DW_MEM, 3)) mem_limit[11:4] <= access.wdata[31:24];
      if (wr(DW_PREF, 0)) pref_base[3:0] <= access.wdata[7:4];
      if (wr(DW_PREF, 1)) pref_base[11:4] <= access.wdata[15:8];
      if (wr(DW_PREF, 2)) pref_limit[3:0] <= access.wdata[23:20];
      if (wr(DW_PREF, 3)) pref_limit[11:4] <= access.wdata[31:24];
      for (int lane = 0; lane < 4; lane++) begin
        if (wr(DW_PREF_BASE_UPPER, 2'(lane))) pref_base_upper[lane*8+:8] <= access.wdata[lane*8+:8];
        if (wr(DW_PREF_LIMIT_UPPER, 2'(lane)))
          pref_limit_upper[lane*8+:8] <= access.wdata[lane*8+:8];
      end
      if (wr(DW_IO_UPPER, 0)) io_base_upper[7:0] <= access.wdata[7:0];
      if (wr(DW_IO_UPPER, 1)) io_base_upper[15:8] <= access.wdata[15:8];
      if (wr(DW_IO_UPPER, 2)) io_limit_upper[7:0] <= access.wdata[23:16];
      if (wr(DW_IO_UPPER, 3)) io_limit_upper[15:8] <= access.wdata[31:24];
      if (wr(DW_BRIDGE, 0)) interrupt_line <= access.wdata[7:0];
      if (wr(DW_BRIDGE, 2)) begin
        bridge_parity_response <= access.wdata[16];
        bridge_serr_enable     <= access.wdata[17];
        secondary_bus_reset    <= access.wdata[22];
      end
      if (wr(DW_PM_CONTROL, 0)) power_state <= access.wdata[1:0];
    end
  end

  // PCI EXPRESS CAPABILITY REGISTERS
  logic [15:0] device_control;
  logic [ 3:0] device_status;  // fatal, nonfatal, correctable in [2:0], UR in [3]
  logic [15:0] link_control;
  logic [ 4:0] root_control;
  logic [15:0] device_control2;
  logic [15:0] link_control2;
  logic        retrain_pulse;
  logic [ 3:0] status_clear;

  assign status_clear = wr(DW_DEVICE_CONTROL, 2) ? access.wdata[19:16] : 4'b0000;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      device_control  <= DEVCTL_RESET;
      device_status   <= '0;
      link_control    <= '0;
      root_control    <= '0;
      device_control2 <= '0;
      link_control2   <= '0;
      retrain_pulse   <= 1'b0;
    end else begin
      if (write && access.dw_index == DW_DEVICE_CONTROL)
        device_control <= merge16(
            device_control, access.wdata[15:0], access.byte_enable[1:0], DEVCTL_WRITABLE
        );
      device_status <= (device_status & ~status_clear) |
          {err_detected.unsupported, err_detected.fatal, err_detected.nonfatal, err_detected.cor};
      if (write && access.dw_index == DW_LINK_CONTROL)
        link_control <= merge16(
            link_control, access.wdata[15:0], access.byte_enable[1:0], LINKCTL_WRITABLE
        );
      retrain_pulse <= wr(DW_LINK_CONTROL, 0) && access.wdata[LINKCTL_RETRAIN_BIT];
      if (wr(DW_ROOT_CONTROL, 0)) root_control <= access.wdata[4:0];
      if (write && access.dw_index == DW_DEVICE_CONTROL2)
        device_control2 <= merge16(
            device_control2, access.wdata[15:0], access.byte_enable[1:0], DEVCTL2_WRITABLE
        );
      if (write && access.dw_index == DW_LINK_CONTROL2)
        link_control2 <= merge16(
            link_control2, access.wdata[15:0], access.byte_enable[1:0], LINKCTL2_WRITABLE
        );
    end
  end

  // MSI CAPABILITY REGISTERS
  logic        msi_enable;
  logic [ 2:0] msi_multiple_enable;
  logic [31:2] msi_address_lo;
  logic [31:0] msi_address_hi;
  logic [15:0] msi_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msi_enable          <= 1'b0;
      msi_multiple_enable <= '0;
      msi_address_lo      <= '0;
      msi_address_hi      <= '0;
      msi_data            <= '0;
    end else begin
      if (wr(DW_MSI_CAP, 2)) begin
        msi_enable          <= access.wdata[16];
        msi_multiple_enable <= access.wdata[22:20];
      end
      if (wr(DW_MSI_ADDRESS_LO, 0)) msi_address_lo[7:2] <= access.wdata[7:2];
      for (int lane = 1; lane < 4; lane++) begin
        if (wr(DW_MSI_ADDRESS_LO, 2'(lane))) msi_address_lo[lane*8+:8] <= access.wdata[lane*8+:8];
      end
      for (int lane = 0; lane < 4; lane++) begin
        if (wr(DW_MSI_ADDRESS_HI, 2'(lane))) msi_address_hi[lane*8+:8] <= access.wdata[lane*8+:8];
      end
      if (wr(DW_MSI_DATA, 0)) msi_data[7:0] <= access.wdata[7:0];
      if (wr(DW_MSI_DATA, 1)) msi_data[15:8] <= access.wdata[15:8];
    end
  end

  // READ MUX
  logic        own_interrupt;
  logic [15:0] link_status;
  logic [31:0] read_value;

  assign own_interrupt = err_interrupt && !msi_enable;

  always_comb begin
    link_status = '0;
    if (link_up) begin
      link_status[3:0] = LINK_SPEED_32GT;
      link_status[9:4] = LINK_WIDTH_X8;
    end
    link_status[11] = link_state == LINK_TRAINING;
    link_status[13] = dl_state == DL_ACTIVE;
  end

  always_comb begin
    read_value = '0;
    case (access.dw_index)
      DW_ID: read_value = ID_VALUE;
      DW_COMMAND: begin
        read_value[0]  = io_enable;
        read_value[1]  = mem_enable;
        read_value[2]  = bus_master_enable;
        read_value[6]  = parity_response;
        read_value[8]  = serr_enable;
        read_value[10] = intx_disable;
        read_value[19] = own_interrupt;
        read_value[20] = 1'b1;
      end
      DW_CLASS: read_value = CLASS_VALUE;
      DW_HEADER: read_value = {8'h00, HEADER_TYPE, 8'h00, cache_line_size};
      DW_BUS: read_value = {8'h00, subordinate_bus, secondary_bus, primary_bus};
      DW_IO: read_value = {16'h0000, io_limit, 4'h1, io_base, 4'h1};
      DW_MEM: read_value = {mem_limit, 4'h0, mem_base, 4'h0};
      DW_PREF: read_value = {pref_limit, 4'h1, pref_base, 4'h1};
      DW_PREF_BASE_UPPER: read_value = pref_base_upper;
      DW_PREF_LIMIT_UPPER: read_value = pref_limit_upper;
      DW_IO_UPPER: read_value = {io_limit_upper, io_base_upper};
      DW_CAP_PTR: read_value = {24'h0, CAP_POINTER};
      DW_BRIDGE: begin
        read_value[7:0]  = interrupt_line;
        read_value[15:8] = INTERRUPT_PIN;
        read_value[16]   = bridge_parity_response;
        read_value[17]   = bridge_serr_enable;
        read_value[22]   = secondary_bus_reset;
      end
      DW_PM_CAP: read_value = PM_CAP_VALUE;
      DW_PM_CONTROL: read_value = {30'h0, power_state};
      DW_PCIE_CAP: read_value = PCIE_CAP_VALUE;
      DW_DEVICE_CAP: read_value = DEVICE_CAP_VALUE;
      DW_DEVICE_CONTROL: read_value = {12'h000, device_status, device_control};
      DW_LINK_CAP: read_value = LINK_CAP_VALUE;
      DW_LINK_CONTROL: read_value = {link_status, link_control};
      DW_ROOT_CONTROL: read_value = {ROOT_CAP_VALUE, 11'h000, root_control};
      DW_DEVICE_CAP2: read_value = DEVICE_CAP2_VALUE;
      DW_DEVICE_CONTROL2: read_value = {16'h0000, device_control2};
      DW_LINK_CAP2: read_value = LINK_CAP2_VALUE;
      DW_LINK_CONTROL2: read_value = {16'h0000, link_control2};
      DW_MSI_CAP:
      read_value = {
        MSI_CONTROL_FIXED | {9'h000, msi_multiple_enable, 3'b000, msi_enable}, 8'h00, MSI_CAP_ID
      };
      DW_MSI_ADDRESS_LO: read_value = {msi_address_lo, 2'b00};
      DW_MSI_ADDRESS_HI: read_value = msi_address_hi;
      DW_MSI_DATA: read_value = {16'h0000, msi_data};
      default: read_value = '0;
    endcase
  end

  // VENDOR CAPABILITY REQUEST
  // The request to lrc_err is registered, so that no path runs from the APB
  // and ECAM ports through this unit into lrc_err. Its read data comes back a
  // cycle later than that of the registers here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vsec_request <= '0;
    end else begin
      vsec_request       <= access;
      vsec_request.valid <= take && in_vsec;
    end
  end

  // ANSWER
  // Every access is answered two cycles after it is taken, the vendor
  // capability's included, so answers never meet and keep the access order.
  logic        answer_apb;
  logic        answer_ecam;
  logic        answer_vsec;
  logic        answer_apb_q;
  logic        answer_ecam_q;
  logic        answer_vsec_q;
  logic [31:0] read_data;
  logic [31:0] read_data_q;
  logic [31:0] answer_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_apb    <= 1'b0;
      answer_ecam   <= 1'b0;
      answer_vsec   <= 1'b0;
      answer_apb_q  <= 1'b0;
      answer_ecam_q <= 1'b0;
      answer_vsec_q <= 1'b0;
      read_data     <= '0;
      read_data_q   <= '0;
    end else begin
      answer_apb    <= take_apb;
      answer_ecam   <= take_ecam;
      answer_vsec   <= take && in_vsec;
      answer_apb_q  <= answer_apb;
      answer_ecam_q <= answer_ecam;
      answer_vsec_q <= answer_vsec;
      if (take) read_data <= read_value;
      read_data_q <= read_data;
    end
  end

  assign answer_data          = answer_vsec_q ? vsec_rdata : read_data_q;
  assign apb_answer.valid     = answer_apb_q;
  assign apb_answer.rdata     = answer_data;
  assign ecam_answer.valid    = answer_ecam_q;
  assign ecam_answer.rdata    = answer_data;

  // LINK REQUESTS
  assign link_retrain_req     = retrain_pulse;
  assign link_hot_reset_req   = secondary_bus_reset;
  assign link_control_disable = link_control[LINKCTL_DISABLE_BIT];

  // INTX VIRTUAL WIRES
  logic [3:0] intx_wire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intx_wire <= '0;
    end else if (!link_up) begin
      intx_wire <= '0;
    end else if (intx_valid) begin
      if (intx_code >= MSG_ASSERT_INTA && intx_code <= MSG_ASSERT_INTD)
        intx_wire[intx_code[1:0]] <= 1'b1;
      else if (intx_code >= MSG_DEASSERT_INTA && intx_code <= MSG_DEASSERT_INTD)
        intx_wire[intx_code[1:0]] <= 1'b0;
    end
  end

  assign intx = intx_disable ? 4'b0000 : intx_wire | {3'b000, own_interrupt};

  // OWN MSI
  logic                interrupt_seen;
  logic                msi_pending;
  msi_request_t        msi_held;
  logic         [15:0] vector_mask;

  assign vector_mask = (16'd1 << msi_multiple_enable) - 16'd1;

  // The message is latched at the event, so a config write while it waits
  // for msi_ready cannot change a request already presented.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interrupt_seen <= 1'b0;
      msi_pending    <= 1'b0;
      msi_held       <= '0;
    end else begin
      interrupt_seen <= err_interrupt;
      if (msi_request.valid && msi_ready) msi_pending <= 1'b0;
      if (err_interrupt && !interrupt_seen && msi_enable && !msi_pending) begin
        msi_pending      <= 1'b1;
        msi_held.address <= {msi_address_hi, msi_address_lo, 2'b00};
        msi_held.data    <= {16'h0000, msi_data & ~vector_mask};
      end
    end
  end

  always_comb begin
    msi_request       = msi_held;
    msi_request.valid = msi_pending && bus_master_enable;
  end

  // SETTINGS
  logic [31:0] timeout_cycles;

  always_comb begin
    case (device_control2[3:0])
      4'h1: timeout_cycles = CTO_75US;
      4'h2: timeout_cycles = CTO_5MS;
      4'h5: timeout_cycles = CTO_30MS;
      4'h6: timeout_cycles = CTO_100MS;
      4'h9: timeout_cycles = CTO_500MS;
      4'hA: timeout_cycles = CTO_2S;
      default: timeout_cycles = CTO_DEFAULT;
    endcase
    if (device_control2[4]) timeout_cycles = CTO_DISABLED;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_settings <= '0;
    end else begin
      cfg_settings                         <= '0;
      cfg_settings.primary_bus             <= primary_bus;
      cfg_settings.secondary_bus           <= secondary_bus;
      cfg_settings.subordinate_bus         <= subordinate_bus;
      cfg_settings.requester_id            <= {primary_bus, 8'h00};
      cfg_settings.mem_enable              <= mem_enable;
      cfg_settings.io_enable               <= io_enable;
      cfg_settings.bus_master_enable       <= bus_master_enable;
      cfg_settings.intx_disable            <= intx_disable;
      cfg_settings.max_payload             <= device_control[7:5];
      cfg_settings.max_read_request        <= device_control[14:12];
      cfg_settings.relaxed_ordering_enable <= device_control[4];
      cfg_settings.ten_bit_tag_enable      <= device_control2[12];
      cfg_settings.ido_request_enable      <= device_control2[8];
      cfg_settings.ido_completion_enable   <= device_control2[9];
      cfg_settings.bridge_mem_base         <= {mem_base, 20'h00000};
      cfg_settings.bridge_mem_limit        <= {mem_limit, 20'hFFFFF};
      cfg_settings.bridge_pref_base        <= {pref_base_upper, pref_base, 20'h00000};
      cfg_settings.bridge_pref_limit       <= {pref_limit_upper, pref_limit, 20'hFFFFF};
      cfg_settings.bridge_io_base          <= {io_base_upper, io_base, 12'h000};
      cfg_settings.bridge_io_limit         <= {io_limit_upper, io_limit, 12'hFFF};
      cfg_settings.cpl_timeout_cycles      <= timeout_cycles;
      cfg_settings.crs_visible             <= root_control[4];
    end
  end

  // ERROR CONTROLS
  always_comb begin
    err_control.cor_report      = device_control[0];
    err_control.nonfatal_report = device_control[1];
    err_control.fatal_report    = device_control[2];
    err_control.ur_report       = device_control[3];
    err_control.command_serr    = serr_enable;
    err_control.serr_cor        = root_control[0];
    err_control.serr_nonfatal   = root_control[1];
    err_control.serr_fatal      = root_control[2];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic reset_seen;

  lrc_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen)
  );

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(take_apb && take_ecam));
  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(answer_apb_q && answer_ecam_q));
  a_no_ready_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !active |-> !apb_ready && !ecam_ready);
  a_msi_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      msi_request.valid && !msi_ready |=> $stable(
      msi_request.address
  ) && $stable(
      msi_request.data
  ));
`endif

endmodule
