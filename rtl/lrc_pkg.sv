// Shared configuration, packet types and unit interface structs of the root port.
package lrc_pkg;

  // ===========================================================================
  // DATAPATH
  // ===========================================================================
  localparam int unsigned DATA_BITS = 512;
  localparam int unsigned DW_PER_BEAT = 16;
  localparam int unsigned BYTES_PER_BEAT = 64;
  localparam int unsigned DW_INDEX_BITS = 4;  // DW position inside a beat
  localparam int unsigned SEQ_BITS = 12;  // link sequence number
  localparam int unsigned TAG_BITS = 10;  // tag as carried in the header
  localparam int unsigned RING_PTR_BITS = 14;  // DW index of a 32 KB ring plus wrap bit
  localparam int unsigned NUM_WINDOWS = 8;
  localparam int unsigned NUM_RAMS = 6;
  localparam int unsigned RAM_READ_LATENCY = 2;  // lrc_ram: request to checked data
  localparam int unsigned CRC_LATENCY = 2;  // lrc_crc32_lane: last beat to result

  typedef logic [DATA_BITS-1:0] beat_t;
  typedef logic [SEQ_BITS-1:0] seq_t;
  typedef logic [RING_PTR_BITS-1:0] ring_ptr_t;
  typedef logic [DW_INDEX_BITS-1:0] dw_index_t;

  // ===========================================================================
  // CONFIGURATION
  // ===========================================================================
  // Sizes below are the product's. The formal configuration shrinks every
  // table that the configuration rules leave free, and header field widths
  // never change.
  typedef struct packed {
    int unsigned axi_id_bits;        // width of AXI ID on both AXI ports
    int unsigned num_tags;           // outbound non-posted tags
    int unsigned np_write_tags;      // tags held back for I/O and config writes
    int unsigned np_write_park;      // non-posted writes parked in lrc_axi_out
    int unsigned cpl_ring_bytes;     // receive completion ring
    int unsigned posted_ring_bytes;  // receive posted ring
    int unsigned replay_bytes;       // replay buffer
    int unsigned replay_entries;     // replay index, also outstanding TLP limit
    int unsigned read_slots;         // 256-byte slots of the inbound read buffer
    int unsigned p_hdr_depth;        // receive posted header queue
    int unsigned np_hdr_depth;       // receive non-posted header queue
    int unsigned cpl_hdr_depth;      // receive completion header queue
    int unsigned tx_p_data_bytes;    // transmit posted data FIFO
    int unsigned tx_hdr_depth;       // transmit header queue per class
    int unsigned ido_entries;        // requester ID table of lrc_order
  } lrc_config_t;

  localparam lrc_config_t LRC_DEFAULT_CONFIG = '{
      axi_id_bits: 8,
      num_tags: 256,
      np_write_tags: 8,
      np_write_park: 8,
      cpl_ring_bytes: 32768,
      posted_ring_bytes: 32768,
      replay_bytes: 32768,
      replay_entries: 2048,
      read_slots: 128,
      p_hdr_depth: 128,
      np_hdr_depth: 128,
      cpl_hdr_depth: 512,
      tx_p_data_bytes: 4096,
      tx_hdr_depth: 32,
      ido_entries: 8
  };

  // Tags, completion ring and completion queue are the smallest that the
  // configuration rules allow, with the tag count a power of two.
  localparam lrc_config_t LRC_FORMAL_CONFIG = '{
      axi_id_bits: 2,
      num_tags: 64,
      np_write_tags: 2,
      np_write_park: 2,
      cpl_ring_bytes: 8192,
      posted_ring_bytes: 1024,
      replay_bytes: 1024,
      replay_entries: 16,
      read_slots: 4,
      p_hdr_depth: 8,
      np_hdr_depth: 8,
      cpl_hdr_depth: 128,
      tx_p_data_bytes: 256,
      tx_hdr_depth: 4,
      ido_entries: 2
  };

  // ===========================================================================
  // CONFIGURATION RULES
  // ===========================================================================
  // A read ticket is answered only once all its pieces are taken and complete,
  // and R bursts do not interleave, so every configuration must carry the
  // largest read on its own: a 4 KB INCR burst, one piece per 128-byte block.
  localparam int unsigned MAX_READ_PIECES = 32;
  localparam int unsigned PIECE_DW = 32;  // one 128-byte block
  localparam int unsigned RESERVE_MARGIN_DW = 64;  // ring DWs kept back for non-posted requests

  // The last line of a receive ring is never filled. The line being assembled
  // then never shares its row with DWs of the previous lap that the consumer
  // still holds, so its write never has to wait.
  localparam int unsigned RING_SPARE_DW = DW_PER_BEAT;
  localparam int unsigned DATA_CREDIT_BYTES = 16;
  localparam int unsigned DATA_CREDIT_LIMIT = 2047;  // unscaled 12-bit field
  localparam int unsigned MIN_PAYLOAD_BYTES = 128;
  localparam int unsigned MAX_PAYLOAD_CODE = 5;  // 4096 bytes

  function automatic int unsigned cfg_read_tags(input lrc_config_t cfg);
    return cfg.num_tags - cfg.np_write_tags;
  endfunction

  // one read tag per piece
  function automatic bit cfg_read_tags_ok(input lrc_config_t cfg);
    return cfg.num_tags >= cfg.np_write_tags + MAX_READ_PIECES;
  endfunction

  // A read's first piece reserves 32 DWs for every piece of it, and only
  // while the ring less the margin has that room. Non-posted requests
  // reserve one DW each without the check, so the margin must cover them
  // and the spare line of the ring.
  function automatic bit cfg_cpl_ring_ok(input lrc_config_t cfg);
    return cfg.cpl_ring_bytes / 4 >= MAX_READ_PIECES * PIECE_DW + RESERVE_MARGIN_DW &&
        cfg.np_write_tags + RING_SPARE_DW <= RESERVE_MARGIN_DW;
  endfunction

  // At the 64-byte RCB a piece draws two completions at most, and a
  // non-posted request one.
  function automatic int unsigned cfg_cpl_draw(input lrc_config_t cfg);
    return 2 * cfg_read_tags(cfg) + cfg.np_write_tags;
  endfunction

  // the tag flags are indexed by the low bits of the wire tag
  function automatic bit cfg_num_tags_ok(input lrc_config_t cfg);
    return cfg.num_tags >= 2 && (cfg.num_tags & (cfg.num_tags - 1)) == 0;
  endfunction

  // written without the subtraction, so a tag count below the rule cannot wrap
  function automatic bit cfg_cpl_queue_ok(input lrc_config_t cfg);
    return cfg.cpl_hdr_depth + cfg.np_write_tags >= 2 * cfg.num_tags;
  endfunction

  // posted data credits cover the ring less its spare line
  function automatic int unsigned cfg_posted_data_credits(input lrc_config_t cfg);
    int unsigned held;
    int unsigned spare;
    held  = cfg.posted_ring_bytes / DATA_CREDIT_BYTES;
    spare = RING_SPARE_DW * 4 / DATA_CREDIT_BYTES;
    if (held <= spare) begin
      return 0;
    end
    return (held - spare < DATA_CREDIT_LIMIT) ? held - spare : DATA_CREDIT_LIMIT;
  endfunction

  // Max_Payload_Size Supported: the largest size the posted data credits cover
  function automatic logic [2:0] cfg_max_payload_code(input lrc_config_t cfg);
    logic [2:0] code;
    code = '0;
    for (int unsigned size = 1; size <= MAX_PAYLOAD_CODE; size++) begin
      if (cfg_posted_data_credits(cfg) * DATA_CREDIT_BYTES >= MIN_PAYLOAD_BYTES << size) begin
        code = 3'(size);
      end
    end
    return code;
  endfunction

  // the posted data credits cover the smallest Max_Payload_Size
  function automatic bit cfg_posted_ring_ok(input lrc_config_t cfg);
    return cfg_posted_data_credits(cfg) * DATA_CREDIT_BYTES >= MIN_PAYLOAD_BYTES;
  endfunction

  // ===========================================================================
  // TLP HEADER
  // ===========================================================================
  // Fmt and Type together, as in byte 0 of the header
  typedef enum logic [7:0] {
    FT_MRD32   = 8'b000_00000,
    FT_MRD64   = 8'b001_00000,
    FT_MWR32   = 8'b010_00000,
    FT_MWR64   = 8'b011_00000,
    FT_IORD    = 8'b000_00010,
    FT_IOWR    = 8'b010_00010,
    FT_CFGRD0  = 8'b000_00100,
    FT_CFGWR0  = 8'b010_00100,
    FT_CFGRD1  = 8'b000_00101,
    FT_CFGWR1  = 8'b010_00101,
    FT_CPL     = 8'b000_01010,
    FT_CPLD    = 8'b010_01010,
    FT_CPLLK   = 8'b000_01011,
    FT_CPLDLK  = 8'b010_01011,
    FT_MSG     = 8'b001_10000,   // routing bits [2:0] vary
    FT_MSGD    = 8'b011_10000    // routing bits [2:0] vary
  } fmt_type_e;

  typedef enum logic [2:0] {
    CPL_SC  = 3'b000,
    CPL_UR  = 3'b001,
    CPL_CRS = 3'b010,
    CPL_CA  = 3'b100
  } cpl_status_e;

  // message codes used by the root port
  localparam logic [7:0] MSG_ASSERT_INTA = 8'h20;
  localparam logic [7:0] MSG_ASSERT_INTB = 8'h21;
  localparam logic [7:0] MSG_ASSERT_INTC = 8'h22;
  localparam logic [7:0] MSG_ASSERT_INTD = 8'h23;
  localparam logic [7:0] MSG_DEASSERT_INTA = 8'h24;
  localparam logic [7:0] MSG_DEASSERT_INTB = 8'h25;
  localparam logic [7:0] MSG_DEASSERT_INTC = 8'h26;
  localparam logic [7:0] MSG_DEASSERT_INTD = 8'h27;
  localparam logic [7:0] MSG_ERR_COR = 8'h30;
  localparam logic [7:0] MSG_ERR_NONFATAL = 8'h31;
  localparam logic [7:0] MSG_ERR_FATAL = 8'h33;

  // Every header field the root port uses, decoded. Request and completion
  // fields share the struct; the unused ones are zero.
  typedef struct packed {
    logic [7:0]  fmt_type;      // fmt_type_e, message routing in [2:0]
    logic [2:0]  tc;
    logic        ido;           // attr[2]
    logic        ro;            // attr[1]
    logic        ns;            // attr[0]
    logic        th;
    logic        td;
    logic        ep;
    logic [1:0]  at;
    logic [9:0]  length;        // DW, 0 means 1024
    logic [15:0] requester_id;
    logic [9:0]  tag;
    logic [3:0]  last_be;
    logic [3:0]  first_be;
    logic [63:0] address;       // byte address, [1:0] zero for requests
    logic [15:0] completer_id;
    logic [2:0]  cpl_status;
    logic        bcm;
    logic [11:0] byte_count;    // 0 means 4096
    logic [6:0]  lower_address;
    logic [7:0]  msg_code;
    logic [15:0] target_id;     // configuration requests: bus, device, function
    logic [9:0]  cfg_register;  // configuration requests: DW register number
  } tlp_hdr_t;

  // fmt bit 0 of the 3-bit Fmt field: 4-DW header
  function automatic logic hdr_is_4dw(input logic [7:0] fmt_type);
    return fmt_type[5];
  endfunction

  function automatic logic hdr_has_data(input logic [7:0] fmt_type);
    return fmt_type[6];
  endfunction

  function automatic logic hdr_is_mem(input logic [7:0] fmt_type);
    return fmt_type[4:0] == 5'b00000;
  endfunction

  function automatic logic hdr_is_cpl(input logic [7:0] fmt_type);
    return fmt_type[4:1] == 4'b0101;
  endfunction

  function automatic logic hdr_is_msg(input logic [7:0] fmt_type);
    return fmt_type[4:3] == 2'b10;
  endfunction

  function automatic logic hdr_is_cfg(input logic [7:0] fmt_type);
    return fmt_type[4:1] == 4'b0010;
  endfunction

  function automatic logic hdr_is_io(input logic [7:0] fmt_type);
    return fmt_type[4:0] == 5'b00010;
  endfunction

  // Posted: memory writes and messages
  function automatic logic hdr_is_posted(input logic [7:0] fmt_type);
    return (hdr_is_mem(fmt_type) && hdr_has_data(fmt_type)) || hdr_is_msg(fmt_type);
  endfunction

  function automatic logic [10:0] hdr_length_dw(input logic [9:0] length);
    return (length == 10'd0) ? 11'd1024 : {1'b0, length};
  endfunction

  // Header DWs in wire order: DW n sits at bits [32n+31:32n], and byte 0 of
  // each DW (first on the wire) at its bits [7:0].
  typedef logic [127:0] hdr_wire_t;

  function automatic logic [31:0] dw_swap(input logic [31:0] be_word);
    return {be_word[7:0], be_word[15:8], be_word[23:16], be_word[31:24]};
  endfunction

  // Headers are built as big-endian DWs and swapped into wire byte order.
  function automatic hdr_wire_t hdr_encode(input tlp_hdr_t h);
    logic [31:0] dw0, dw1, dw2, dw3;
    dw0 = {h.fmt_type, h.tag[9], h.tc, h.tag[8], h.ido, 1'b0, h.th,
           h.td, h.ep, h.ro, h.ns, h.at, h.length};
    dw1 = '0;
    dw2 = '0;
    dw3 = '0;
    if (hdr_is_cpl(h.fmt_type)) begin
      dw1 = {h.completer_id, h.cpl_status, h.bcm, h.byte_count};
      dw2 = {h.requester_id, h.tag[7:0], 1'b0, h.lower_address};
    end else if (hdr_is_msg(h.fmt_type)) begin
      dw1 = {h.requester_id, h.tag[7:0], h.msg_code};
      dw2 = h.address[63:32];
      dw3 = h.address[31:0];
    end else if (hdr_is_cfg(h.fmt_type)) begin
      dw1 = {h.requester_id, h.tag[7:0], h.last_be, h.first_be};
      dw2 = {h.target_id, 4'b0000, h.cfg_register, 2'b00};
    end else begin
      dw1 = {h.requester_id, h.tag[7:0], h.last_be, h.first_be};
      if (hdr_is_4dw(h.fmt_type)) begin
        dw2 = h.address[63:32];
        dw3 = {h.address[31:2], 2'b00};
      end else begin
        dw2 = {h.address[31:2], 2'b00};
      end
    end
    return {dw_swap(dw3), dw_swap(dw2), dw_swap(dw1), dw_swap(dw0)};
  endfunction

  function automatic tlp_hdr_t hdr_decode(input hdr_wire_t w);
    tlp_hdr_t h;
    logic [31:0] dw0, dw1, dw2, dw3;
    dw0 = dw_swap(w[31:0]);
    dw1 = dw_swap(w[63:32]);
    dw2 = dw_swap(w[95:64]);
    dw3 = dw_swap(w[127:96]);
    h = '0;
    h.fmt_type = dw0[31:24];
    h.tc = dw0[22:20];
    h.ido = dw0[18];
    h.th = dw0[16];
    h.td = dw0[15];
    h.ep = dw0[14];
    h.ro = dw0[13];
    h.ns = dw0[12];
    h.at = dw0[11:10];
    h.length = dw0[9:0];
    if (hdr_is_cpl(h.fmt_type)) begin
      h.completer_id = dw1[31:16];
      h.cpl_status = dw1[15:13];
      h.bcm = dw1[12];
      h.byte_count = dw1[11:0];
      h.requester_id = dw2[31:16];
      h.tag = {dw0[23], dw0[19], dw2[15:8]};
      h.lower_address = dw2[6:0];
    end else begin
      h.requester_id = dw1[31:16];
      h.tag = {dw0[23], dw0[19], dw1[15:8]};
      if (hdr_is_msg(h.fmt_type)) begin
        h.msg_code = dw1[7:0];
        h.address = {dw2, dw3};
      end else begin
        h.last_be = dw1[7:4];
        h.first_be = dw1[3:0];
        if (hdr_is_cfg(h.fmt_type)) begin
          h.target_id = dw2[31:16];
          h.cfg_register = dw2[11:2];
        end else if (hdr_is_4dw(h.fmt_type)) begin
          h.address = {dw2, dw3[31:2], 2'b00};
        end else begin
          h.address = {32'h0, dw2[31:2], 2'b00};
        end
      end
    end
    return h;
  endfunction

  // ===========================================================================
  // DLLP
  // ===========================================================================
  typedef enum logic [7:0] {
    DLLP_ACK         = 8'h00,
    DLLP_NAK         = 8'h10,
    DLLP_INITFC1_P   = 8'h40,
    DLLP_INITFC1_NP  = 8'h50,
    DLLP_INITFC1_CPL = 8'h60,
    DLLP_INITFC2_P   = 8'hC0,
    DLLP_INITFC2_NP  = 8'hD0,
    DLLP_INITFC2_CPL = 8'hE0,
    DLLP_UPDATEFC_P  = 8'h80,
    DLLP_UPDATEFC_NP = 8'h90,
    DLLP_UPDATEFC_CPL = 8'hA0
  } dllp_type_e;

  // SDP token bytes that open a DLLP packet
  localparam logic [7:0] SDP_BYTE0 = 8'hF0;
  localparam logic [7:0] SDP_BYTE1 = 8'hAC;
  // STP token low nibble of byte 0
  localparam logic [3:0] STP_NIBBLE = 4'hF;

  // DLLP body bytes 0..3 in wire order, byte 0 at [7:0]
  typedef logic [31:0] dllp_body_t;

  typedef enum logic [1:0] {
    FC_P   = 2'd0,
    FC_NP  = 2'd1,
    FC_CPL = 2'd2
  } fc_class_e;

  // ===========================================================================
  // LINK INTERFACE
  // ===========================================================================
  // One link beat with its packet markers. Slot 0 is the lower DW index.
  typedef struct packed {
    beat_t           data;
    logic [1:0]      start;       // a packet starts in this beat
    dw_index_t [1:0] start_dw;    // DW of its framing token
    logic [1:0]      start_dllp;  // the packet is a DLLP
    logic [1:0]      stop;        // a packet ends in this beat
    dw_index_t [1:0] stop_dw;     // its last DW
    logic [1:0]      stop_bad;    // the TLP is nullified
    logic [1:0]      stop_rx_err; // receive only: physical layer error in the packet
  } link_beat_t;

  typedef enum logic [1:0] {
    LINK_DOWN     = 2'd0,
    LINK_TRAINING = 2'd1,
    LINK_UP       = 2'd2,
    LINK_DISABLED = 2'd3
  } link_state_e;

  // ===========================================================================
  // DATA LINK LAYER
  // ===========================================================================
  typedef enum logic [1:0] {
    DL_INACTIVE = 2'd0,
    DL_INIT1    = 2'd1,
    DL_INIT2    = 2'd2,
    DL_ACTIVE   = 2'd3
  } dl_state_e;

  typedef struct packed {
    logic valid;
    logic nak;
    seq_t seq;
  } acknak_t;

  // Credit values of one class. As a limit (tx_credit_limit) these are the
  // device's cumulative CREDIT_LIMIT counters, modulo 2^8 and 2^12, with the
  // infinite flags taken from its InitFC values of zero. As an allocation
  // (rx_credits) they are the root port's cumulative CREDITS_ALLOCATED.
  typedef struct packed {
    logic [7:0]  hdr;
    logic [11:0] data;
    logic        hdr_inf;
    logic        data_inf;
  } fc_credit_t;

  typedef struct packed {
    fc_credit_t p;
    fc_credit_t np;
    fc_credit_t cpl;
  } fc_credits_t;

  // DLLP requests from the receive side to lrc_dl_tx
  typedef struct packed {
    acknak_t acknak;        // ACK or NAK to send, latest wins
    logic    send_initfc1;  // keep sending InitFC1 for P, NP and Cpl
    logic    send_initfc2;  // keep sending InitFC2 for P, NP and Cpl
  } dllp_request_t;

  // Receive stream from lrc_dl_rx to lrc_rx_tl: the link beat after DLLPs
  // were removed, with TLP DWs marked. Framing and LCRC DWs stay in place.
  typedef struct packed {
    beat_t           data;
    logic [15:0]     tlp_dw;      // header and payload DWs
    logic [1:0]      start;       // TLP framing DW in this beat
    dw_index_t [1:0] start_dw;
    logic [1:0]      stop;        // TLP LCRC DW in this beat
    dw_index_t [1:0] stop_dw;
  } rx_stream_t;

  typedef enum logic [1:0] {
    VERDICT_GOOD      = 2'd0,
    VERDICT_BAD       = 2'd1,
    VERDICT_DUPLICATE = 2'd2,
    VERDICT_NULLIFIED = 2'd3
  } verdict_e;

  // Verdicts ride with the stream beat that carries the TLP's LCRC DW:
  // slot i belongs to the TLP that stops at rx_stream.stop_dw[i].
  typedef struct packed {
    logic [1:0]     valid;
    verdict_e [1:0] kind;
  } rx_verdict_t;

  // ===========================================================================
  // TRANSACTION LAYER STREAMS
  // ===========================================================================
  // One TLP per transfer: the header with the first beat, payload from DW 0
  typedef struct packed {
    tlp_hdr_t hdr;
    logic     sop;
    logic     eop;
    beat_t    data;
    logic     bad;    // uncorrectable data error somewhere in the TLP: nullify
  } tlp_beat_t;

  // Header-only completion (UR, CA) from lrc_rx_tl to lrc_tx_tl
  typedef struct packed {
    tlp_hdr_t hdr;
  } cpl_request_t;

  // ===========================================================================
  // RINGS AND BUFFERS
  // ===========================================================================
  typedef struct packed {
    logic      valid;
    logic [8:0] line;   // 64-byte line of a 32 KB buffer
  } line_read_t;

  typedef struct packed {
    logic  valid;
    beat_t data;
    logic [7:0] uncorrectable;   // per 64-bit word
  } line_data_t;

  // Two adjacent lines in one access, the second one wrapping at the ring end
  typedef struct packed {
    logic      valid;
    logic [8:0] line;   // first line of the pair
    logic      second;  // the next line is used, so its errors count
  } pair_read_t;

  typedef struct packed {
    logic            valid;
    beat_t [1:0]     data;            // index 0 is the requested line
    logic [1:0][7:0] uncorrectable;   // per 64-bit word, zero for an unused second line
  } pair_data_t;

  // ===========================================================================
  // ERRORS
  // ===========================================================================
  typedef enum logic [4:0] {
    ERR_BAD_TLP          = 5'd0,
    ERR_BAD_DLLP         = 5'd1,
    ERR_REPLAY_TIMEOUT   = 5'd2,
    ERR_REPLAY_ROLLOVER  = 5'd3,
    ERR_RECEIVER         = 5'd4,
    ERR_CORRECTED_INT    = 5'd5,
    ERR_DL_PROTOCOL      = 5'd6,
    ERR_SURPRISE_DOWN    = 5'd7,
    ERR_POISONED         = 5'd8,
    ERR_FC_PROTOCOL      = 5'd9,
    ERR_CPL_TIMEOUT      = 5'd10,
    ERR_COMPLETER_ABORT  = 5'd11,
    ERR_UNEXPECTED_CPL   = 5'd12,
    ERR_RX_OVERFLOW      = 5'd13,
    ERR_MALFORMED        = 5'd14,
    ERR_ECRC             = 5'd15,
    ERR_UNSUPPORTED      = 5'd16,
    ERR_UNCORRECTABLE_INT = 5'd17
  } err_kind_e;
  localparam int unsigned NUM_ERR_KINDS = 18;

  typedef logic [NUM_ERR_KINDS-1:0] err_set_t;

  // One unit's error events in a cycle, with one header to log
  typedef struct packed {
    err_set_t  set;        // one bit per err_kind_e
    logic      log_valid;
    err_kind_e log_kind;
    hdr_wire_t log_hdr;
  } err_report_t;

  typedef enum logic [1:0] {
    MSG_SEV_COR      = 2'd0,
    MSG_SEV_NONFATAL = 2'd1,
    MSG_SEV_FATAL    = 2'd2
  } msg_severity_e;

  // ERR_COR, ERR_NONFATAL and ERR_FATAL received from below
  typedef struct packed {
    logic          valid;
    msg_severity_e severity;
    logic [15:0]   source_id;
  } err_message_t;

  // Containment and link-down drain, broadcast by lrc_err. drain stays high
  // from the trigger or link down until the link-facing state is reset;
  // link_reset is one cycle wide and returns that state to reset values.
  typedef struct packed {
    logic contain;      // containment active
    logic drain;        // drop inbound, answer every outbound request
    logic link_reset;   // reset tags, credits, sequence numbers, queues
  } drain_t;

  // Drain status back to lrc_err
  typedef struct packed {
    logic outbound_answered;  // lrc_tag_tracker: every request answered and accepted
    logic manager_idle;       // lrc_axi_in: no AXI transaction outstanding
    logic transmit_empty;     // lrc_tx_tl and lrc_dl_tx: queues and replay empty
    logic receive_empty;      // lrc_rx_tl and lrc_order: queues empty
  } drain_status_t;

  // ===========================================================================
  // SETTINGS FROM REGISTERS AND CONFIGURATION SPACE
  // ===========================================================================
  typedef enum logic [1:0] {
    WIN_MEM = 2'd0,
    WIN_IO  = 2'd1,
    WIN_CFG = 2'd2
  } window_kind_e;

  // An AXI address range of 4 KB granules and the PCIe address of its base
  typedef struct packed {
    logic         enable;
    window_kind_e kind;
    logic [63:0]  base;
    logic [63:0]  limit;    // last byte address, inclusive
    logic [63:0]  target;
  } window_t;

  typedef enum logic [2:0] {
    RAM_REPLAY       = 3'd0,
    RAM_REPLAY_INDEX = 3'd1,
    RAM_POSTED_RING  = 3'd2,
    RAM_CPL_RING     = 3'd3,
    RAM_READ_BUFFER  = 3'd4,
    RAM_TX_POSTED    = 3'd5
  } ram_id_e;

  // Error injection per RAM: flip one or two bits of the next line written
  typedef struct packed {
    logic single_bit;
    logic double_bit;
  } ecc_inject_t;

  typedef struct packed {
    // bus numbers and own identity
    logic [7:0]  primary_bus;
    logic [7:0]  secondary_bus;
    logic [7:0]  subordinate_bus;
    logic [15:0] requester_id;          // the root port's own ID
    // command and control
    logic        mem_enable;
    logic        io_enable;
    logic        bus_master_enable;
    logic        intx_disable;
    logic [2:0]  max_payload;           // 0: 128 bytes
    logic [2:0]  max_read_request;      // 0: 128 bytes
    logic        ten_bit_tag_enable;
    logic        ido_request_enable;
    logic        ido_completion_enable;
    logic        relaxed_ordering_enable;
    logic        ecrc_check_enable;
    logic        strict_posted;
    // bridge windows toward the device, for the peer-to-peer UR check
    logic [31:0] bridge_mem_base;
    logic [31:0] bridge_mem_limit;
    logic [63:0] bridge_pref_base;
    logic [63:0] bridge_pref_limit;
    logic [31:0] bridge_io_base;
    logic [31:0] bridge_io_limit;
    // outbound windows and the inbound MSI window
    window_t [NUM_WINDOWS-1:0] window;
    logic [63:0] msi_base;
    logic [63:0] msi_limit;
    logic [31:0] cpl_timeout_cycles;    // never zero, bit 31 never set
    logic [7:0]  crs_retry_count;       // zero: no re-issue
    logic        crs_visible;           // CRS Software Visibility Enable
    // timers, zero selects the default
    logic [15:0] replay_timer_limit;
    logic [15:0] acknak_latency_limit;
    logic [15:0] updatefc_period;
    // error injection
    ecc_inject_t [NUM_RAMS-1:0] ecc_inject;
  } settings_t;

  // ECC events per RAM to lrc_regs and lrc_err
  typedef struct packed {
    logic corrected;
    logic uncorrectable;
  } ecc_event_t;

  // ===========================================================================
  // OUTBOUND REQUEST TRACKING
  // ===========================================================================
  // Local configuration access, from lrc_axi_out and lrc_regs to lrc_cfg
  typedef struct packed {
    logic        valid;
    logic        write;
    logic [9:0]  dw_index;   // DW index in the 4 KB space
    logic [3:0]  byte_enable;
    logic [31:0] wdata;
  } cfg_access_t;

  typedef struct packed {
    logic        valid;
    logic [31:0] rdata;
  } cfg_answer_t;

  // Tag state returned by lrc_tag_tracker for each completion lookup
  typedef struct packed {
    logic        valid;
    logic [9:0]  tag;
    logic [15:0] requester_id;
    logic [11:0] byte_count;
    logic [6:0]  lower_address;
    logic [10:0] length;      // DW
    logic [2:0]  cpl_status;
  } cpl_lookup_t;

  typedef struct packed {
    logic valid;
    logic expected;          // the completion matches an outstanding tag
    logic last;              // it completes the tag
  } cpl_match_t;

  // A committed completion released in order by lrc_order
  typedef struct packed {
    tlp_hdr_t  hdr;
    ring_ptr_t ring_pos;     // first payload DW in the completion ring
  } cpl_release_t;

  // A completion as lrc_rx_tl queues it, two cycles before its earliest release
  typedef struct packed {
    logic         valid;
    cpl_release_t completion;
  } cpl_ahead_t;

  // A committed posted write or device read released by lrc_order
  typedef struct packed {
    tlp_hdr_t  hdr;
    ring_ptr_t ring_pos;     // first payload DW in the posted ring
    logic      no_write;     // retire without an AXI write (dropped, poisoned)
    logic      msi;          // address inside the MSI window
  } inbound_request_t;

  // The root port's own MSI, from lrc_cfg to lrc_axi_in
  typedef struct packed {
    logic        valid;
    logic [63:0] address;
    logic [31:0] data;
  } msi_request_t;

  // ===========================================================================
  // DEFAULT AXI AND APB TYPES
  // ===========================================================================
  // lrc_top takes its bus structs as type parameters; these are the defaults
  // and the ones the testbench uses.
  localparam int unsigned AXI_ID_BITS = 8;
  localparam int unsigned AXI_ADDR_BITS = 64;
  localparam int unsigned APB_ADDR_BITS = 16;

  typedef struct packed {
    logic [AXI_ID_BITS-1:0]   id;
    logic [AXI_ADDR_BITS-1:0] addr;
    logic [7:0]               len;
    logic [2:0]               size;
    logic [1:0]               burst;
    logic                     lock;
    logic [3:0]               cache;
    logic [2:0]               prot;
    logic [3:0]               qos;
  } axi_ax_t;

  typedef struct packed {
    beat_t                     data;
    logic [BYTES_PER_BEAT-1:0] strb;
    logic                      last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_BITS-1:0] id;
    logic [1:0]             resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_BITS-1:0] id;
    beat_t                  data;
    logic [1:0]             resp;
    logic                   last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   ar_ready;
    logic   w_ready;
    logic   b_valid;
    axi_b_t b;
    logic   r_valid;
    axi_r_t r;
  } axi_resp_t;

  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  typedef struct packed {
    logic                     psel;
    logic                     penable;
    logic                     pwrite;
    logic [APB_ADDR_BITS-1:0] paddr;
    logic [31:0]              pwdata;
    logic [3:0]               pstrb;
    logic [2:0]               pprot;
  } apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } apb_resp_t;

endpackage
