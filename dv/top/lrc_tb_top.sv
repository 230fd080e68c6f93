// Testbench wrapper: lrc_top with its bus structs flattened to cocotbext names.
module lrc_tb_top
  import lrc_pkg::*;
#(
    parameter bit FORMAL_CONFIG = 1'b0  // build lrc_top with LRC_FORMAL_CONFIG
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // outbound AXI subordinate
    input  logic [AXI_ID_BITS-1:0]   s_axi_awid,
    input  logic [AXI_ADDR_BITS-1:0] s_axi_awaddr,
    input  logic [7:0]               s_axi_awlen,
    input  logic [2:0]               s_axi_awsize,
    input  logic [1:0]               s_axi_awburst,
    input  logic                     s_axi_awlock,
    input  logic [3:0]               s_axi_awcache,
    input  logic [2:0]               s_axi_awprot,
    input  logic [3:0]               s_axi_awqos,
    input  logic                     s_axi_awvalid,
    output logic                     s_axi_awready,
    input  logic [DATA_BITS-1:0]     s_axi_wdata,
    input  logic [BYTES_PER_BEAT-1:0] s_axi_wstrb,
    input  logic                     s_axi_wlast,
    input  logic                     s_axi_wvalid,
    output logic                     s_axi_wready,
    output logic [AXI_ID_BITS-1:0]   s_axi_bid,
    output logic [1:0]               s_axi_bresp,
    output logic                     s_axi_bvalid,
    input  logic                     s_axi_bready,
    input  logic [AXI_ID_BITS-1:0]   s_axi_arid,
    input  logic [AXI_ADDR_BITS-1:0] s_axi_araddr,
    input  logic [7:0]               s_axi_arlen,
    input  logic [2:0]               s_axi_arsize,
    input  logic [1:0]               s_axi_arburst,
    input  logic                     s_axi_arlock,
    input  logic [3:0]               s_axi_arcache,
    input  logic [2:0]               s_axi_arprot,
    input  logic [3:0]               s_axi_arqos,
    input  logic                     s_axi_arvalid,
    output logic                     s_axi_arready,
    output logic [AXI_ID_BITS-1:0]   s_axi_rid,
    output logic [DATA_BITS-1:0]     s_axi_rdata,
    output logic [1:0]               s_axi_rresp,
    output logic                     s_axi_rlast,
    output logic                     s_axi_rvalid,
    input  logic                     s_axi_rready,
    // inbound AXI manager
    output logic [AXI_ID_BITS-1:0]   m_axi_awid,
    output logic [AXI_ADDR_BITS-1:0] m_axi_awaddr,
    output logic [7:0]               m_axi_awlen,
    output logic [2:0]               m_axi_awsize,
    output logic [1:0]               m_axi_awburst,
    output logic                     m_axi_awlock,
    output logic [3:0]               m_axi_awcache,
    output logic [2:0]               m_axi_awprot,
    output logic [3:0]               m_axi_awqos,
    output logic                     m_axi_awvalid,
    input  logic                     m_axi_awready,
    output logic [DATA_BITS-1:0]     m_axi_wdata,
    output logic [BYTES_PER_BEAT-1:0] m_axi_wstrb,
    output logic                     m_axi_wlast,
    output logic                     m_axi_wvalid,
    input  logic                     m_axi_wready,
    input  logic [AXI_ID_BITS-1:0]   m_axi_bid,
    input  logic [1:0]               m_axi_bresp,
    input  logic                     m_axi_bvalid,
    output logic                     m_axi_bready,
    output logic [AXI_ID_BITS-1:0]   m_axi_arid,
    output logic [AXI_ADDR_BITS-1:0] m_axi_araddr,
    output logic [7:0]               m_axi_arlen,
    output logic [2:0]               m_axi_arsize,
    output logic [1:0]               m_axi_arburst,
    output logic                     m_axi_arlock,
    output logic [3:0]               m_axi_arcache,
    output logic [2:0]               m_axi_arprot,
    output logic [3:0]               m_axi_arqos,
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    input  logic [AXI_ID_BITS-1:0]   m_axi_rid,
    input  logic [DATA_BITS-1:0]     m_axi_rdata,
    input  logic [1:0]               m_axi_rresp,
    input  logic                     m_axi_rlast,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready,
    // registers
    input  logic                     apb_psel,
    input  logic                     apb_penable,
    input  logic                     apb_pwrite,
    input  logic [APB_ADDR_BITS-1:0] apb_paddr,
    input  logic [31:0]              apb_pwdata,
    input  logic [3:0]               apb_pstrb,
    input  logic [2:0]               apb_pprot,
    output logic                     apb_pready,
    output logic [31:0]              apb_prdata,
    output logic                     apb_pslverr,
    // interrupts
    output logic [3:0]               intx,
    output logic                     err_cor,
    output logic                     err_nonfatal,
    output logic                     err_fatal,
    // link transmit
    output logic                     link_tx_valid,
    input  logic                     link_tx_ready,
    output logic [DATA_BITS-1:0]     link_tx_data,
    output logic [1:0]               link_tx_start,
    output logic [7:0]               link_tx_start_dw,
    output logic [1:0]               link_tx_start_dllp,
    output logic [1:0]               link_tx_stop,
    output logic [7:0]               link_tx_stop_dw,
    output logic [1:0]               link_tx_stop_bad,
    // link receive
    input  logic                     link_rx_valid,
    input  logic [DATA_BITS-1:0]     link_rx_data,
    input  logic [1:0]               link_rx_start,
    input  logic [7:0]               link_rx_start_dw,
    input  logic [1:0]               link_rx_start_dllp,
    input  logic [1:0]               link_rx_stop,
    input  logic [7:0]               link_rx_stop_dw,
    input  logic [1:0]               link_rx_stop_bad,
    input  logic [1:0]               link_rx_stop_rx_err,
    // link control
    input  logic                     link_up,
    input  logic [1:0]               link_state,
    output logic                     link_retrain_req,
    output logic                     link_hot_reset_req,
    output logic                     link_disable_req
);

  localparam lrc_config_t CFG = FORMAL_CONFIG ? LRC_FORMAL_CONFIG : LRC_DEFAULT_CONFIG;

  axi_req_t   s_axi_req;
  axi_resp_t  s_axi_resp;
  axi_req_t   m_axi_req;
  axi_resp_t  m_axi_resp;
  apb_req_t   apb_req;
  apb_resp_t  apb_resp;
  link_beat_t link_tx;
  link_beat_t link_rx;

  // SUBORDINATE
  assign s_axi_req.aw = '{
          id: s_axi_awid,
          addr: s_axi_awaddr,
          len: s_axi_awlen,
          size: s_axi_awsize,
          burst: s_axi_awburst,
          lock: s_axi_awlock,
          cache: s_axi_awcache,
          prot: s_axi_awprot,
          qos: s_axi_awqos
      };
  assign s_axi_req.aw_valid = s_axi_awvalid;
  assign s_axi_req.w = '{data: s_axi_wdata, strb: s_axi_wstrb, last: s_axi_wlast};
  assign s_axi_req.w_valid = s_axi_wvalid;
  assign s_axi_req.b_ready = s_axi_bready;
  assign s_axi_req.ar = '{
          id: s_axi_arid,
          addr: s_axi_araddr,
          len: s_axi_arlen,
          size: s_axi_arsize,
          burst: s_axi_arburst,
          lock: s_axi_arlock,
          cache: s_axi_arcache,
          prot: s_axi_arprot,
          qos: s_axi_arqos
      };
  assign s_axi_req.ar_valid = s_axi_arvalid;
  assign s_axi_req.r_ready = s_axi_rready;

  assign s_axi_awready = s_axi_resp.aw_ready;
  assign s_axi_wready = s_axi_resp.w_ready;
  assign s_axi_bid = s_axi_resp.b.id;
  assign s_axi_bresp = s_axi_resp.b.resp;
  assign s_axi_bvalid = s_axi_resp.b_valid;
  assign s_axi_arready = s_axi_resp.ar_ready;
  assign s_axi_rid = s_axi_resp.r.id;
  assign s_axi_rdata = s_axi_resp.r.data;
  assign s_axi_rresp = s_axi_resp.r.resp;
  assign s_axi_rlast = s_axi_resp.r.last;
  assign s_axi_rvalid = s_axi_resp.r_valid;

  // MANAGER
  assign m_axi_awid = m_axi_req.aw.id;
  assign m_axi_awaddr = m_axi_req.aw.addr;
  assign m_axi_awlen = m_axi_req.aw.len;
  assign m_axi_awsize = m_axi_req.aw.size;
  assign m_axi_awburst = m_axi_req.aw.burst;
  assign m_axi_awlock = m_axi_req.aw.lock;
  assign m_axi_awcache = m_axi_req.aw.cache;
  assign m_axi_awprot = m_axi_req.aw.prot;
  assign m_axi_awqos = m_axi_req.aw.qos;
  assign m_axi_awvalid = m_axi_req.aw_valid;
  assign m_axi_wdata = m_axi_req.w.data;
  assign m_axi_wstrb = m_axi_req.w.strb;
  assign m_axi_wlast = m_axi_req.w.last;
  assign m_axi_wvalid = m_axi_req.w_valid;
  assign m_axi_bready = m_axi_req.b_ready;
  assign m_axi_arid = m_axi_req.ar.id;
  assign m_axi_araddr = m_axi_req.ar.addr;
  assign m_axi_arlen = m_axi_req.ar.len;
  assign m_axi_arsize = m_axi_req.ar.size;
  assign m_axi_arburst = m_axi_req.ar.burst;
  assign m_axi_arlock = m_axi_req.ar.lock;
  assign m_axi_arcache = m_axi_req.ar.cache;
  assign m_axi_arprot = m_axi_req.ar.prot;
  assign m_axi_arqos = m_axi_req.ar.qos;
  assign m_axi_arvalid = m_axi_req.ar_valid;
  assign m_axi_rready = m_axi_req.r_ready;

  assign m_axi_resp.aw_ready = m_axi_awready;
  assign m_axi_resp.w_ready = m_axi_wready;
  assign m_axi_resp.b = '{id: m_axi_bid, resp: m_axi_bresp};
  assign m_axi_resp.b_valid = m_axi_bvalid;
  assign m_axi_resp.ar_ready = m_axi_arready;
  assign m_axi_resp.r = '{id: m_axi_rid, data: m_axi_rdata, resp: m_axi_rresp, last: m_axi_rlast};
  assign m_axi_resp.r_valid = m_axi_rvalid;

  // APB
  assign apb_req = '{
          psel: apb_psel,
          penable: apb_penable,
          pwrite: apb_pwrite,
          paddr: apb_paddr,
          pwdata: apb_pwdata,
          pstrb: apb_pstrb,
          pprot: apb_pprot
      };
  assign apb_pready = apb_resp.pready;
  assign apb_prdata = apb_resp.prdata;
  assign apb_pslverr = apb_resp.pslverr;

  // LINK
  assign link_tx_data = link_tx.data;
  assign link_tx_start = link_tx.start;
  assign link_tx_start_dw = link_tx.start_dw;
  assign link_tx_start_dllp = link_tx.start_dllp;
  assign link_tx_stop = link_tx.stop;
  assign link_tx_stop_dw = link_tx.stop_dw;
  assign link_tx_stop_bad = link_tx.stop_bad;

  assign link_rx = '{
          data: link_rx_data,
          start: link_rx_start,
          start_dw: link_rx_start_dw,
          start_dllp: link_rx_start_dllp,
          stop: link_rx_stop,
          stop_dw: link_rx_stop_dw,
          stop_bad: link_rx_stop_bad,
          stop_rx_err: link_rx_stop_rx_err
      };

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
      .link_state        (link_state_e'(link_state)),
      .link_retrain_req  (link_retrain_req),
      .link_hot_reset_req(link_hot_reset_req),
      .link_disable_req  (link_disable_req)
  );

endmodule
