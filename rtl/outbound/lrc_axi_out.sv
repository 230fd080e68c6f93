// Outbound AXI bridge: windows, TLP formation, splitting, ECAM decode and local configuration access.
module lrc_axi_out
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    parameter type axi_req_t = lrc_pkg::axi_req_t,
    parameter type axi_resp_t = lrc_pkg::axi_resp_t,
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  settings_t                         settings,
    input  drain_t                            drain,
    input  logic         [              31:0] now,
    // AXI subordinate: AW, W and AR; B and R leave through lrc_tag_tracker
    input  axi_req_t                          s_axi_req,
    // verilator lint_off UNUSEDSIGNAL
    // Only the R handshake of lrc_tag_tracker is read, for the AR pacing.
    input  axi_resp_t                         s_axi_resp,
    // verilator lint_on UNUSEDSIGNAL
    output logic                              aw_ready,
    output logic                              w_ready,
    output logic                              ar_ready,
    // TLPs to lrc_tx_tl
    output logic                              p_valid,
    input  logic                              p_ready,
    output tlp_beat_t                         p_tlp,
    output logic                              np_valid,
    input  logic                              np_ready,
    output tlp_beat_t                         np_tlp,
    // local configuration space
    output cfg_access_t                       cfg_request,
    input  logic                              cfg_ready,
    input  cfg_answer_t                       cfg_answer,
    output err_report_t                       err,
    // free tags offered by lrc_tag_tracker
    input  logic                              rd_tag_valid,
    input  logic         [TAG_INDEX_BITS-1:0] rd_tag,
    input  logic                              np_tag_valid,
    input  logic         [TAG_INDEX_BITS-1:0] np_tag,
    // read pieces and parked writes taking them
    input  logic                              rd_take_ready,
    output logic                              rd_take_valid,
    output logic                              rd_take_np,
    output logic                              rd_take_phantom,
    output tag_info_t                         rd_take_info,
    output logic         [               8:0] rd_next_pieces,
    output logic                              wr_take_valid,
    output logic                              wr_take_discard,
    output tag_info_t                         wr_take_info,
    // response tickets
    output logic                              read_ticket_valid,
    input  logic                              read_ticket_ready,
    output read_ticket_t                      read_ticket,
    output logic                              write_ticket_valid,
    input  logic                              write_ticket_ready,
    output axi_id_t                           write_ticket_id,
    output logic         [              31:0] write_ticket_time,
    output logic         [               8:0] write_ticket_beats,
    output logic                              write_done_valid,
    input  logic                              write_done_ready,
    output write_done_t                       write_done,
    // CRS re-issue of a configuration request
    input  logic                              reissue_valid,
    output logic                              reissue_ready,
    input  logic         [TAG_INDEX_BITS-1:0] reissue_tag,
    input  logic                              read_abandon,
    input  logic                              park_expire,
    output logic                              outbound_busy
);

  localparam int unsigned NP_TAGS = CFG.np_write_tags;
  localparam int unsigned NP_INDEX_BITS = (NP_TAGS > 1) ? $clog2(NP_TAGS) : 1;
  localparam logic [TAG_INDEX_BITS-1:0] NP_BASE = TAG_INDEX_BITS'(CFG.num_tags - NP_TAGS);

  typedef enum logic [1:0] {
    SOURCE_NONE = 2'd0,
    SOURCE_REISSUE = 2'd1,
    SOURCE_PARK = 2'd2,
    SOURCE_READ = 2'd3
  } source_e;

  // ===========================================================================
  // DRAIN REGISTER
  // ===========================================================================
  // The drain controls are registered here, so no path runs from the drain
  // port to a ready output or into the paths. The unit follows the drain one
  // cycle after lrc_tag_tracker.
  drain_t drain_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_held <= '0;
    end else begin
      drain_held <= drain;
    end
  end

  // ===========================================================================
  // PATHS
  // ===========================================================================
  source_e     source;
  source_e     source_held;
  logic        read_tlp_valid;
  logic        read_tlp_ready;
  tlp_beat_t   read_tlp;
  logic        read_cfg_valid;
  logic        read_cfg_ready;
  cfg_access_t read_cfg_access;
  logic        read_busy;
  logic        read_wants_np;
  logic        read_done;

  logic        park_valid;
  logic        park_ready;
  tlp_beat_t   park_tlp;
  logic        park_push;
  logic        park_in_ready;
  parked_t     park_entry;
  logic        park_head_valid;
  logic        park_leave;
  logic        park_busy;
  logic        write_cfg_valid;
  logic        write_cfg_ready;
  cfg_access_t write_cfg_access;
  logic        write_busy;

  assign read_done = s_axi_resp.r_valid && s_axi_req.r_ready && s_axi_resp.r.last;

  lrc_axi_out_read #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t)
  ) u_read (
      .clk         (clk),
      .rst_n       (rst_n),
      .settings    (settings),
      .drain       (drain_held),
      .now         (now),
      .s_axi_req   (s_axi_req),
      .ar_ready    (ar_ready),
      .read_done   (read_done),
      .abandon     (read_abandon),
      .rd_tag_valid(rd_tag_valid),
      .rd_tag      (rd_tag),
      .np_tag_valid(np_tag_valid),
      .np_tag      (np_tag),
      .take_ready  (rd_take_ready),
      .park_take   (wr_take_valid && !wr_take_discard),
      .take_valid  (rd_take_valid),
      .take_np     (rd_take_np),
      .take_phantom(rd_take_phantom),
      .take_info   (rd_take_info),
      .next_pieces (rd_next_pieces),
      .ticket_valid(read_ticket_valid),
      .ticket_ready(read_ticket_ready),
      .ticket      (read_ticket),
      .wants_np_tag(read_wants_np),
      .tlp_valid   (read_tlp_valid),
      .tlp_ready   (read_tlp_ready),
      .tlp         (read_tlp),
      .cfg_valid   (read_cfg_valid),
      .cfg_ready   (read_cfg_ready),
      .cfg_access  (read_cfg_access),
      .cfg_answer  (cfg_answer),
      .busy        (read_busy)
  );

  lrc_axi_out_write #(
      .axi_req_t(axi_req_t)
  ) u_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .settings     (settings),
      .drain        (drain_held),
      .now          (now),
      .s_axi_req    (s_axi_req),
      .aw_ready     (aw_ready),
      .w_ready      (w_ready),
      .ticket_valid (write_ticket_valid),
      .ticket_ready (write_ticket_ready),
      .ticket_id    (write_ticket_id),
      .ticket_time  (write_ticket_time),
      .ticket_beats (write_ticket_beats),
      .done_valid   (write_done_valid),
      .done_ready   (write_done_ready),
      .done         (write_done),
      .p_valid      (p_valid),
      .p_ready      (p_ready),
      .p_tlp        (p_tlp),
      .park_push    (park_push),
      .park_in_ready(park_in_ready),
      .park_entry   (park_entry),
      .cfg_valid    (write_cfg_valid),
      .cfg_ready    (write_cfg_ready),
      .cfg_access   (write_cfg_access),
      .busy         (write_busy)
  );

  // In drain, and at its deadline, a parked write leaves without a TLP and its
  // tag take is marked discard. A tag is taken only into an empty TLP
  // register, not in the cycle it empties, so no path runs from np_ready to
  // the take.
  assign park_leave      = drain_held.drain || park_expire;
  assign wr_take_discard = park_leave;
  assign wr_take_valid   = park_head_valid &&
                           (park_leave || (np_tag_valid && !read_wants_np && !park_valid));

  lrc_axi_out_park #(
      .CFG(CFG)
  ) u_park (
      .clk               (clk),
      .rst_n             (rst_n),
      .ten_bit_tag_enable(settings.ten_bit_tag_enable),
      .park_push         (park_push),
      .park_in_ready     (park_in_ready),
      .park_entry        (park_entry),
      .head_valid        (park_head_valid),
      .np_tag            (np_tag),
      .take              (wr_take_valid),
      .take_tlp          (wr_take_valid && !park_leave),
      .take_info         (wr_take_info),
      .park_valid        (park_valid),
      .park_ready        (park_ready),
      .park_tlp          (park_tlp),
      .busy              (park_busy)
  );

  // ===========================================================================
  // LOCAL CONFIGURATION ARBITER
  // ===========================================================================
  always_comb begin
    if (read_cfg_valid) begin
      cfg_request = read_cfg_access;
    end else begin
      cfg_request = write_cfg_access;
    end
  end

  assign read_cfg_ready  = read_cfg_valid && cfg_ready;
  assign write_cfg_ready = !read_cfg_valid && write_cfg_valid && cfg_ready;

  // ===========================================================================
  // RE-ISSUE STORE
  // ===========================================================================
  // Every I/O and configuration TLP is kept by its tag until the tag is
  // reused, so a CRS completion can send the same request again. Such a TLP
  // is one beat with at most one DW of data, so only that DW is kept.
  parked_t                       store         [NP_TAGS];
  logic                          reissue_held;
  tlp_beat_t                     reissue_tlp;
  logic                          store_write;
  logic      [NP_INDEX_BITS-1:0] store_index;
  logic      [NP_INDEX_BITS-1:0] reissue_index;

  assign reissue_ready = !reissue_held;
  assign reissue_index = NP_INDEX_BITS'(reissue_tag - NP_BASE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reissue_held <= 1'b0;
    end else if (reissue_valid && reissue_ready) begin
      reissue_held <= 1'b1;
    end else if (np_valid && np_ready && source == SOURCE_REISSUE) begin
      reissue_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (reissue_valid && reissue_ready) begin
      reissue_tlp <= parked_tlp(store[reissue_index]);
    end
    if (store_write) begin
      store[store_index].hdr  <= np_tlp.hdr;
      store[store_index].data <= np_tlp.data[31:0];
    end
  end

  // ===========================================================================
  // NP ARBITER
  // ===========================================================================
  // A presented TLP stays selected until lrc_tx_tl takes it.

  always_comb begin
    source = SOURCE_NONE;
    if (source_held != SOURCE_NONE) begin
      source = source_held;
    end else if (reissue_held) begin
      source = SOURCE_REISSUE;
    end else if (park_valid) begin
      source = SOURCE_PARK;
    end else if (read_tlp_valid) begin
      source = SOURCE_READ;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_held <= SOURCE_NONE;
    end else if (np_valid && !np_ready) begin
      source_held <= source;
    end else begin
      source_held <= SOURCE_NONE;
    end
  end

  always_comb begin
    np_valid = 1'b0;
    np_tlp   = read_tlp;
    case (source)
      SOURCE_REISSUE: begin
        np_valid = 1'b1;
        np_tlp   = reissue_tlp;
      end
      SOURCE_PARK: begin
        np_valid = 1'b1;
        np_tlp   = park_tlp;
      end
      SOURCE_READ: begin
        np_valid = 1'b1;
        np_tlp   = read_tlp;
      end
      default: np_valid = 1'b0;
    endcase
  end

  assign park_ready = np_ready && source == SOURCE_PARK;
  assign read_tlp_ready = np_ready && source == SOURCE_READ;

  assign store_write = np_valid && np_ready && source != SOURCE_REISSUE && !hdr_is_mem(
      np_tlp.hdr.fmt_type
  );
  assign store_index = NP_INDEX_BITS'(TAG_INDEX_BITS'(np_tlp.hdr.tag) - NP_BASE);

  assign err = '0;
  assign outbound_busy = read_busy || write_busy || park_busy || reissue_held;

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

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      np_valid && !np_ready |=> np_valid && $stable(
      np_tlp
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_axi_req.ar_valid && !ar_ready |=> s_axi_req.ar_valid);

  // lrc_tag_tracker records one tag take per cycle
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rd_take_valid && !rd_take_phantom |-> !wr_take_valid || wr_take_discard);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) park_expire |-> park_head_valid);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      store_write |-> TAG_INDEX_BITS'(np_tlp.hdr.tag) >= NP_BASE);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      store_write |-> np_tlp.sop && np_tlp.eop && !np_tlp.bad && np_tlp.hdr.length <= 10'd1);
`endif

endmodule
