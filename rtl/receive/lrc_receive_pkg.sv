// Types shared by the receive transaction layer and the inbound ordering engine.
package lrc_receive_pkg;
  import lrc_pkg::*;

  // verilator lint_off UNUSEDPARAM
  // lrc_rx_tl and lrc_order share the package and each uses a part of it

  // ===========================================================================
  // POSTED NUMBERS
  // ===========================================================================
  // Posted entries between arrival and retirement are bounded by the header
  // queue and the data credit FIFO, far below 2048, so twelve bits keep the
  // window test of lrc_order exact.
  localparam int unsigned POSTED_NUMBER_BITS = 12;
  typedef logic [POSTED_NUMBER_BITS-1:0] posted_number_t;

  localparam int unsigned ARRIVALS = 2;  // commits per beat

  // ===========================================================================
  // RECEIVE CREDITS
  // ===========================================================================
  // unscaled limit of the 8-bit header credit field
  localparam int unsigned HDR_CREDIT_LIMIT = 127;
  // NP data is never stored. A UR or CA completion entry carries the data
  // credits of its request, which can be every NP data credit.
  localparam int unsigned NP_DATA_CREDITS = 16;
  localparam int unsigned NP_DATA_CREDIT_BITS = $clog2(NP_DATA_CREDITS + 1);

  typedef enum logic [1:0] {
    ARRIVAL_POSTED = 2'd0,
    ARRIVAL_NP     = 2'd1,
    ARRIVAL_CPL    = 2'd2
  } arrival_class_e;

  // A committed TLP, reported in arrival order so that it can be numbered or stamped
  typedef struct packed {
    logic           valid;
    arrival_class_e kind;
    logic [15:0]    id;     // requester ID, or completer ID of a completion
    logic           ido;
    logic           ro;
  } arrival_t;

  // Stamp returned for an NP or completion arrival
  typedef struct packed {
    logic           stamped;  // zero for relaxed-ordered completions
    posted_number_t number;
  } stamp_t;

  // ===========================================================================
  // RECEIVE PIPELINE
  // ===========================================================================
  localparam int unsigned SEGMENTS = 3;  // carried TLP, then the two that start
  localparam int unsigned LANES = 3;
  localparam int unsigned TLP_DW_BITS = 11;  // DWs of one TLP, header to digest
  localparam logic [31:0] ECRC_RESIDUE = 32'h2144DF1C;  // CRC over a TLP and its digest

  typedef enum logic [1:0] {
    SEG_CARRY  = 2'd0,
    SEG_FIRST  = 2'd1,
    SEG_SECOND = 2'd2
  } segment_e;

  // One TLP's part of a beat, as the decode stage hands it on
  typedef struct packed {
    logic                   present;      // framing, TLP DWs or LCRC in this beat
    logic                   hdr_event;    // header completed here, or the TLP ended short
    logic                   short_tlp;    // ended before its header was complete
    logic                   stop;
    verdict_e               verdict;
    logic [4:0]             first_pos;    // first TLP DW in the beat
    logic [4:0]             count;        // TLP DWs in the beat
    logic [TLP_DW_BITS-1:0] offset;       // TLP DW index of first_pos
    logic [1:0]             lane;
    logic [1:0]             lookup_slot;
    hdr_wire_t              hdr_wire;
  } segment_t;

  // What the commit stage does with a TLP, from its header alone
  typedef enum logic [3:0] {
    ACT_DROP         = 4'd0,  // dropped, with its error
    ACT_POSTED_WRITE = 4'd1,  // posted ring and queue
    ACT_POSTED_DROP  = 4'd2,  // posted ring and queue, retired without a write
    ACT_INTX         = 4'd3,  // posted queue, no data
    ACT_ERR_MESSAGE  = 4'd4,  // to lrc_err
    ACT_MESSAGE_DROP = 4'd5,  // dropped, ERR_UNSUPPORTED
    ACT_NP_READ      = 4'd6,  // non-posted queue
    ACT_NP_REJECT    = 4'd7,  // UR or CA completion
    ACT_CPL          = 4'd8   // completion ring and queue once matched
  } action_e;

  typedef struct packed {
    action_e     action;
    logic        err_valid;
    err_kind_e   err_kind;
    logic        reject_ca;     // ACT_NP_REJECT: CA instead of UR
    fc_class_e   fc_class;
    logic [9:0]  data_credits;  // 4-DW units of the header's length
    logic [10:0] payload_dws;
    logic [2:0]  hdr_dws;
  } check_t;

  // Queue entries and the events that fill them
  typedef struct packed {
    stamp_t           stamp;
    inbound_request_t request;
  } np_entry_t;

  typedef struct packed {
    stamp_t       stamp;
    cpl_release_t completion;
    logic         ecrc_bad;    // set one cycle after the push
  } cpl_entry_t;

  typedef struct packed {
    logic [15:0]                    requester_id;
    logic [9:0]                     tag;
    logic                           ido;
    logic                           ro;
    logic                           ns;
    logic                           completer_abort;  // CA, otherwise UR
    logic                           locked;           // answered with CplLk
    logic [NP_DATA_CREDIT_BITS-1:0] data_credits;
    logic [11:0]                    byte_count;
    logic [6:0]                     lower_address;
  } reject_entry_t;

  typedef struct packed {
    msg_severity_e severity;
    logic [15:0]   source_id;
  } message_entry_t;

  // ===========================================================================
  // CHECK STAGE
  // ===========================================================================
  localparam int unsigned RINGS = 2;
  localparam int unsigned RING_POSTED = 0;
  localparam int unsigned RING_CPL = 1;

  // One TLP's part of a beat after its header checks
  typedef struct packed {
    logic             live;             // present in a beat that is not flushed
    logic             stop;
    logic             good;             // stops here with a good verdict
    logic             from_ctx;         // header decoded in an earlier beat
    tlp_hdr_t         hdr;
    hdr_wire_t        hdr_wire;
    check_t           check;
    logic             expected;
    logic             bad_length;
    logic             credit_overflow;
    logic             drop;             // ends here and is not kept, ring refusals aside
    logic [RINGS-1:0] ring;             // header routes the payload to this ring
    logic [4:0]       pay_pos;
    logic [4:0]       pay_count;
    logic [1:0]       lane;
  } decoded_t;

  // Payload DWs of each TLP in one ring append, packed from DW 0
  typedef struct packed {
    logic [SEGMENTS-1:0]      append;
    logic [SEGMENTS-1:0][4:0] ahead;    // DWs of the TLPs ahead of it
    logic [SEGMENTS-1:0][4:0] through;  // the same, with its own
  } ring_plan_t;

  // A TLP that ended with a good verdict, handed to the buffer stage
  typedef struct packed {
    logic       valid;
    action_e    action;
    check_t     check;
    tlp_hdr_t   hdr;
    hdr_wire_t  hdr_wire;
    ring_ptr_t  ring_pos;
    logic [1:0] lane;
    logic       ecrc_check;
    logic       err_valid;
    err_kind_e  err_kind;
    logic       cpl_slot;
  } event_t;

  // verilator lint_on UNUSEDPARAM

endpackage
