// Tag table: tag pools, completion checks, releases, quarantine and completion ring accounting.
module lrc_tag_table
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags),
    localparam int unsigned POS_BITS = cpl_position_bits(CFG.cpl_ring_bytes)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Bus numbers, tag mode and retry count are read, link_reset of drain.
    input  settings_t                         settings,
    input  drain_t                            drain,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                              offer_flush,        // the link reset, for the offers
    // free tags and takes from lrc_axi_out
    output logic                              rd_tag_valid,
    output logic         [TAG_INDEX_BITS-1:0] rd_tag,
    output logic                              np_tag_valid,
    output logic         [TAG_INDEX_BITS-1:0] np_tag,
    input  logic                              rd_take_valid,
    input  logic                              rd_take_np,
    input  logic                              rd_take_phantom,
    input  tag_info_t                         rd_take_info,
    input  logic         [               8:0] rd_next_pieces,     // zero unless a first piece is next
    input  logic                              wr_take_valid,
    input  logic                              wr_take_discard,
    input  tag_info_t                         wr_take_info,
    // lrc_tx_tl
    input  logic                              np_sent_valid,
    input  logic         [      TAG_BITS-1:0] np_sent_tag,
    input  logic                              np_cancel_valid,
    input  logic         [      TAG_BITS-1:0] np_cancel_tag,
    output logic         [  CFG.num_tags-1:0] tag_expired,
    // completion checks and releases
    input  cpl_lookup_t  [               2:0] cpl_lookup,
    output cpl_match_t   [               2:0] cpl_match,
    input  logic                              cpl_release_valid,
    output logic                              cpl_release_ready,
    input  cpl_release_t                      cpl_release,
    input  logic         [TAG_INDEX_BITS-1:0] cpl_release_tag,    // the release tag, from a register
    input  logic         [TAG_INDEX_BITS-1:0] ahead_tag,
    input  tlp_hdr_t                          ahead_hdr,
    output logic                              ahead_done,
    output logic                              reissue_valid,
    input  logic                              reissue_ready,
    output logic         [TAG_INDEX_BITS-1:0] reissue_tag,
    // tag state for the answer engines
    input  logic         [TAG_INDEX_BITS-1:0] r_query_tag,
    output logic                              r_complete,
    output logic         [               2:0] r_status,
    output logic                              r_is_config,
    output logic                              r_crs_vendor,       // CRS gives the Vendor ID value
    output logic                              r_split,
    output logic         [      POS_BITS-1:0] r_base0,
    output logic         [      POS_BITS-1:0] r_base1,
    output logic         [               4:0] r_first_dw,
    output logic         [               5:0] r_length,
    input  logic         [TAG_INDEX_BITS-1:0] b_query_tag,
    output logic                              b_complete,
    input  logic                              r_consume_valid,
    input  logic         [TAG_INDEX_BITS-1:0] r_consume_tag,
    input  logic                              r_timeout_valid,
    input  logic         [TAG_INDEX_BITS-1:0] r_timeout_tag,
    input  logic                              r_walk_timeout_valid,
    input  logic         [TAG_INDEX_BITS-1:0] r_walk_timeout_tag,
    input  logic                              b_consume_valid,
    input  logic         [TAG_INDEX_BITS-1:0] b_consume_tag,
    input  logic                              b_timeout_valid,
    input  logic         [TAG_INDEX_BITS-1:0] b_timeout_tag,
    output logic                              complete_valid,
    output logic         [TAG_INDEX_BITS-1:0] complete_tag,
    output logic                              complete_ok,        // SC without EP
    // ring and status
    output ring_ptr_t                         cpl_ring_free_ptr,
    output logic         [  TAG_INDEX_BITS:0] quarantine_count,
    output err_report_t                       err
);

  localparam int unsigned NUM_TAGS = CFG.num_tags;
  localparam int unsigned NP_TAGS = CFG.np_write_tags;
  localparam int unsigned READ_TAGS = NUM_TAGS - NP_TAGS;
  localparam int unsigned NP_BASE = READ_TAGS;
  localparam int unsigned RING_DW = CFG.cpl_ring_bytes / 4;
  localparam int unsigned NP_INDEX_BITS = (NP_TAGS > 1) ? $clog2(NP_TAGS) : 1;
  localparam int unsigned RECORDS = cpl_records(CFG.num_tags);
  localparam int unsigned COUNT_BITS = $clog2(RECORDS) + 1;
  localparam int signed RESERVE_LIMIT = RING_DW - 2 * BLOCK_DW;
  localparam int signed RECORD_LIMIT = RECORDS - 2 * NP_TAGS;

  typedef logic [TAG_INDEX_BITS-1:0] tag_t;
  typedef logic [NP_INDEX_BITS-1:0] np_index_t;
  typedef logic [COUNT_BITS-1:0] record_count_t;
  typedef logic signed [RING_PTR_BITS:0] room_dw_t;
  typedef logic signed [COUNT_BITS:0] room_records_t;

  // room for every piece of a read, or no check for a piece after the first
  function automatic logic fits_pieces(input room_dw_t dw, input room_records_t records,
                                       input logic [8:0] pieces);
    return pieces == '0 || (!dw[RING_PTR_BITS] && !records[COUNT_BITS] &&
                            int'(dw) >= int'({pieces, 5'd0}) && int'(records) >= int'({pieces, 1'b0}));
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // The prefix is checked by the lookup.
  function automatic tag_t tag_index(input logic [TAG_BITS-1:0] wire_tag);
    return tag_t'(wire_tag);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Non-posted tags are the last NP_TAGS, so their low bits number them.
  function automatic np_index_t np_index(input tag_t tag);
    return np_index_t'(tag - tag_t'(NP_BASE));
  endfunction

  // ===========================================================================
  // TAG STATE
  // ===========================================================================
  // Only one-bit flags stay in flops: those that every cycle looks at for
  // many tags, and those that a release must see in its own cycle. The lower
  // address is the one field kept as well, because the release cycle checks
  // it. Every other field is read from register files, in the lookup, in the
  // release stage after the release cycle, or a cycle ahead for the read
  // engine.
  logic [NUM_TAGS-1:0] allocated;
  logic [NUM_TAGS-1:0] sent;
  logic [NUM_TAGS-1:0] complete;
  logic [NUM_TAGS-1:0] released;  // first completion released
  logic [NUM_TAGS-1:0] split;
  logic [NUM_TAGS-1:0] quarantined;
  logic [NUM_TAGS-1:0] expired;
  logic [NUM_TAGS-1:0] to_free;
  logic [NUM_TAGS-1:0] life;  // flips at every take, kept in the tag's records
  logic [NUM_TAGS-1:0] crosses;  // a memory read cut at the 64-byte boundary
  logic [ NP_TAGS-1:0] np_write;
  logic [ NP_TAGS-1:0] retry_left;  // a configuration request that a CRS re-issues
  logic [ NP_TAGS-1:0] retried;
  logic [ NP_TAGS-1:0] vendor_read;  // a configuration read of both Vendor ID bytes
  logic [ NP_TAGS-1:0] crs_vendor;  // a CRS ends it with the Vendor ID answer
  logic [         6:0] lower                                                       [NUM_TAGS];

  assign tag_expired = expired;

  // ===========================================================================
  // TAKES
  // ===========================================================================
  logic flush;

  assign flush = drain.link_reset;

  // A read reserves ring space and records for all its pieces when its
  // first piece takes a tag, and later pieces need only a free tag. A read
  // that waits for room therefore holds no tag and no record.
  logic          [              8:0] held_pieces;  // reserved for pieces of the current read
  room_dw_t                          room_dw;  // RESERVE_LIMIT less reserved and held DWs
  room_records_t                     room_records;
  logic                              room_fits;  // the compare for this cycle's piece, registered
  logic                              collect;
  tag_t                     collect_tag;
  logic                     free_valid;
  tag_t                     free_head;
  logic                     free_pop;

  lrc_tag_table_free #(
      .CFG(CFG)
  ) u_free_tags (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .to_free    (to_free),
      .collect    (collect),
      .collect_tag(collect_tag),
      .free_valid (free_valid),
      .free_head  (free_head),
      .free_pop   (free_pop)
  );

  // The room is compared a cycle ahead with the pieces that lrc_axi_out
  // gives for its next piece, so the offer reads only flops. Non-posted
  // takes are not checked, so the rooms can go below zero.
  assign rd_tag_valid = free_valid && room_fits && !offer_flush;
  assign rd_tag       = free_head;
  assign free_pop     = rd_take_valid && !rd_take_np && !rd_take_phantom;

  // NP pool: eight tags, next free one registered
  logic np_take;
  tag_t np_take_tag;
  logic np_next_valid;
  tag_t np_next;

  assign np_take      = (rd_take_valid && rd_take_np) || (wr_take_valid && !wr_take_discard);
  assign np_take_tag  = np_next;
  assign np_tag_valid = np_next_valid && !offer_flush;
  assign np_tag       = np_next;

  // taken tag and what it was taken for
  logic                wr_take;
  logic                take;
  logic                take_np;
  tag_t                take_tag;
  // verilator lint_off UNUSEDSIGNAL
  // Kind, configuration flag and lower address are read.
  tag_info_t           info;
  // verilator lint_on UNUSEDSIGNAL
  tag_fields_t         take_fields;
  logic [NUM_TAGS-1:0] take_each;

  assign wr_take     = wr_take_valid && !wr_take_discard;
  assign take        = (rd_take_valid && !rd_take_phantom) || wr_take;
  assign take_np     = wr_take || rd_take_np;
  assign take_tag    = take_np ? np_take_tag : free_head;
  assign info        = wr_take ? wr_take_info : rd_take_info;

  // The take ports arrive late, so the fields of both are worked out and the
  // take only selects them. The per-tag enables are decoded from the two
  // registered heads for the same reason.
  assign take_fields = wr_take ? tag_fields(wr_take_info) : tag_fields(rd_take_info);

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (t >= int'(NP_BASE)) begin
        take_each[t] = take && take_np && np_take_tag == tag_t'(t);
      end else begin
        take_each[t] = take && !take_np && free_head == tag_t'(t);
      end
    end
  end

  // ===========================================================================
  // COMPLETION LOOKUP
  // ===========================================================================
  lrc_tag_table_lookup #(
      .CFG(CFG)
  ) u_lookup (
      .clk        (clk),
      .rst_n      (rst_n),
      .settings   (settings),
      .take       (take),
      .take_tag   (take_tag),
      .take_fields(take_fields),
      .allocated  (allocated),
      .sent       (sent),
      .complete   (complete),
      .released   (released),
      .cpl_lookup (cpl_lookup),
      .cpl_match  (cpl_match)
  );

  // ===========================================================================
  // RELEASE
  // ===========================================================================
  // The release cycle decides from the flags and the lower address, so that
  // the tag completes in this cycle. The lookup checked the lengths. The tag
  // number comes from the release lookahead register, never from the port.
  // verilator lint_off UNUSEDSIGNAL
  // The error report reads the header.
  tlp_hdr_t                 rel_hdr;
  // verilator lint_on UNUSEDSIGNAL
  tag_t                     rel_tag;
  np_index_t                rel_np_index;
  logic                     rel_take;
  logic                     rel_second;
  logic                     rel_data;
  logic                     rel_completes;
  logic                     rel_crs_retry;
  logic      [POS_BITS-1:0] rel_base;
  logic                     rel_bad;
  logic      [         2:0] rel_status;
  logic      [         5:0] rel_length;
  logic                     rel_discard;  // the tag timed out: the data is dropped at once
  logic                     rel_accept;
  logic                     rel_unfit;
  logic                     reissue_held;
  logic      [NUM_TAGS-1:0] accept_each;
  logic                     active;  // out of reset

  // Ready comes from a flop a cycle after reset ends, so that rst_n does not
  // reach the release logic as data.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  assign rel_hdr           = cpl_release.hdr;
  assign rel_tag           = cpl_release_tag;
  assign rel_np_index      = np_index(rel_tag);
  assign cpl_release_ready = active && !reissue_held;
  assign rel_take          = cpl_release_valid && cpl_release_ready;

  lrc_tag_table_decide #(
      .CFG(CFG)
  ) u_decide (
      .drain        (drain.drain),
      .rel_take     (rel_take),
      .rel_tag      (rel_tag),
      .cpl_release  (cpl_release),
      .allocated    (allocated),
      .sent         (sent),
      .complete     (complete),
      .released     (released),
      .quarantined  (quarantined),
      .crosses      (crosses),
      .np_write     (np_write),
      .retry_left   (retry_left),
      .lower        (lower),
      .accept_each  (accept_each),
      .rel_second   (rel_second),
      .rel_data     (rel_data),
      .rel_length   (rel_length),
      .rel_accept   (rel_accept),
      .rel_unfit    (rel_unfit),
      .rel_crs_retry(rel_crs_retry),
      .rel_completes(rel_completes),
      .rel_bad      (rel_bad),
      .rel_status   (rel_status),
      .rel_base     (rel_base),
      .ahead_tag    (ahead_tag),
      .ahead_hdr    (ahead_hdr),
      .ahead_done   (ahead_done)
  );

  assign rel_discard = quarantined[rel_tag] ||
                       (r_timeout_valid && r_timeout_tag == rel_tag) ||
                       (r_walk_timeout_valid && r_walk_timeout_tag == rel_tag) ||
                       (b_timeout_valid && b_timeout_tag == rel_tag);

  // tags completed by a release, for the ticket slots
  assign complete_valid = rel_accept && rel_completes;
  assign complete_tag = rel_tag;
  assign complete_ok = !rel_bad;
  assign reissue_valid = reissue_held;

  // SECOND STAGE
  logic                     record_push;
  tag_t                     record_tag;
  logic                     record_life;
  logic [              5:0] record_length;
  logic                     record_dropped;
  logic [RING_PTR_BITS-1:0] release_returned_dw;
  logic                     retry_update;
  tag_t                     retry_tag;
  np_index_t                retry_index;
  logic                     retry_still_left;
  logic                     cancel_ok;
  tag_t                     cancel_tag;
  tag_t                     sent_tag;

  assign retry_index = np_index(retry_tag);
  assign cancel_tag  = tag_index(np_cancel_tag);
  assign sent_tag    = tag_index(np_sent_tag);
  assign cancel_ok   = np_cancel_valid && expired[cancel_tag];

  lrc_tag_table_release #(
      .CFG(CFG)
  ) u_release (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .settings        (settings),
      .take            (take),
      .take_tag        (take_tag),
      .take_fields     (take_fields),
      .rel_take        (rel_take),
      .rel_accept      (rel_accept),
      .rel_unfit       (rel_unfit),
      .rel_tag         (rel_tag),
      .rel_first       (!rel_second),
      .rel_data        (rel_data),
      .rel_length      (rel_length),
      .rel_status      (rel_status),
      .rel_bad         (rel_bad),
      .rel_completes   (rel_completes),
      .rel_crs_retry   (rel_crs_retry),
      .rel_retried     (retried[rel_np_index]),
      .rel_discard     (rel_discard),
      .rel_life        (life[rel_tag]),
      .rel_hdr         (rel_hdr),
      .cancel          (cancel_ok),
      .cancel_tag      (cancel_tag),
      .record_push     (record_push),
      .record_tag      (record_tag),
      .record_life     (record_life),
      .record_length   (record_length),
      .record_dropped  (record_dropped),
      .returned_dw     (release_returned_dw),
      .retry_update    (retry_update),
      .retry_tag       (retry_tag),
      .retry_left      (retry_still_left),
      .r_query_tag     (r_query_tag),
      .r_query_released(released[r_query_tag]),
      .r_status        (r_status),
      .err             (err)
  );

  // ===========================================================================
  // ARRIVAL RECORDS AND RING SPACE
  // ===========================================================================
  logic            record_pop;
  logic      [5:0] record_pop_length;
  ring_ptr_t       free_ptr;
  logic            records_empty;

  lrc_tag_table_records #(
      .CFG(CFG)
  ) u_records (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .push        (record_push),
      .push_tag    (record_tag),
      .push_life   (record_life),
      .push_length (record_length),
      .push_dropped(record_dropped),
      .allocated   (allocated),
      .quarantined (quarantined),
      .life        (life),
      .pop         (record_pop),
      .pop_length  (record_pop_length),
      .free_ptr    (free_ptr),
      .empty       (records_empty)
  );

  // Drain reaches the table a cycle after lrc_rx_tl, which clears its copy of
  // the free pointer in the link reset cycle and loads it again in the next.
  // The pointer leaves as zero while the reset is applied here, so that both
  // ends of the ring restart together.
  assign cpl_ring_free_ptr = flush ? '0 : free_ptr;

  // ===========================================================================
  // FINISH EVENTS
  // ===========================================================================
  logic [     NUM_TAGS-1:0] free_now;
  logic                     sent_freed;
  logic [     NUM_TAGS-1:0] quarantine_now;
  logic [     NUM_TAGS-1:0] expire_now;
  logic [              2:0] quarantine_added;
  logic                     quarantine_undone;
  logic                     rel_frees;
  logic [RING_PTR_BITS-1:0] returned_dw;
  logic [RING_PTR_BITS-1:0] returned_q;  // returns count a cycle late, which only holds tags back
  logic [RING_PTR_BITS-1:0] reserved_add;
  logic [              8:0] held_from;
  logic [              8:0] held_after;
  logic [              8:0] held_next;
  logic [              2:0] records_add;
  logic [              2:0] records_back;
  logic [              2:0] records_back_q;
  room_dw_t                 room_dw_kept;
  room_dw_t                 room_dw_taken;
  room_dw_t                 room_dw_next;
  room_records_t            room_records_kept;
  room_records_t            room_records_taken;
  room_records_t            room_records_next;

  lrc_tag_table_finish #(
      .CFG(CFG)
  ) u_finish (
      .clk             (clk),
      .rst_n           (rst_n),
      .r_consume_valid (r_consume_valid),
      .r_consume_tag   (r_consume_tag),
      .r_timeout_valid (r_timeout_valid),
      .r_timeout_tag   (r_timeout_tag),
      .r_walk_timeout_valid(r_walk_timeout_valid),
      .r_walk_timeout_tag  (r_walk_timeout_tag),
      .b_consume_valid (b_consume_valid),
      .b_consume_tag   (b_consume_tag),
      .b_timeout_valid (b_timeout_valid),
      .b_timeout_tag   (b_timeout_tag),
      .complete        (complete),
      .sent            (sent),
      .quarantined     (quarantined),
      .rel_accept      (rel_accept),
      .rel_completes   (rel_completes),
      .rel_tag         (rel_tag),
      .np_sent_valid   (np_sent_valid),
      .sent_tag        (sent_tag),
      .cancel_ok       (cancel_ok),
      .cancel_tag      (cancel_tag),
      .free_now        (free_now),
      .sent_freed      (sent_freed),
      .quarantine_now  (quarantine_now),
      .expire_now      (expire_now),
      .quarantine_added(quarantine_added),
      .quarantine_undone(quarantine_undone),
      .rel_frees       (rel_frees)
  );

  // The release decision comes late, so the quarantine count is worked out
  // with and without the release completing its tag, and the release only
  // selects.
  logic     [TAG_INDEX_BITS:0] count_kept;
  logic     [TAG_INDEX_BITS:0] count_released;
  logic                        sent_quarantined;
  logic                        sent_undone;

  assign sent_quarantined = np_sent_valid && expired[sent_tag] && !sent_freed;
  assign sent_undone      = sent_quarantined && rel_frees && sent_tag == rel_tag;
  assign count_kept       = quarantine_count + (TAG_INDEX_BITS + 1)'(quarantine_added) +
                            (TAG_INDEX_BITS + 1)'(sent_quarantined);
  assign count_released   = count_kept - (TAG_INDEX_BITS + 1)'(quarantine_undone) -
                            (TAG_INDEX_BITS + 1)'(sent_undone) - (TAG_INDEX_BITS + 1)'(quarantined[rel_tag]);

  // A tag that ends in any other way than a completion or a cancel is
  // complete by then, so the finish slots read no lengths.
  always_comb begin
    returned_dw = release_returned_dw;
    if (record_pop) begin
      returned_dw = returned_dw + RING_PTR_BITS'(record_pop_length);
    end
    reserved_add = '0;
    if (rd_take_valid && !rd_take_phantom) begin
      reserved_add = RING_PTR_BITS'(rd_take_info.length);
    end

    // Dropped copies were never reserved. Their record still returns its
    // length when it pops, so the length is added here to keep the sum.
    if (rel_unfit && rel_data) begin
      reserved_add = reserved_add + RING_PTR_BITS'(rel_length);
    end
  end

  // RECORD COUNTS
  // A read tag reserves two records and a non-posted tag one. What a tag
  // did not use returns when it completes or is cancelled.
  always_comb begin
    records_add = '0;
    if (rd_take_valid && !rd_take_phantom) begin
      records_add = rd_take_np ? 3'd1 : 3'd2;
    end
    if (wr_take) begin
      records_add = records_add + 3'd1;
    end
    if (rel_unfit && rel_data) begin
      records_add = records_add + 3'd1;
    end

    records_back = 3'(record_pop);
    if (rel_accept && rel_completes && !rel_crs_retry) begin
      records_back = records_back + ((rel_tag >= tag_t'(NP_BASE)) ? 3'd1 : 3'd2) -
                     3'(released[rel_tag]) - 3'(rel_data);
    end
    if (cancel_ok) begin
      records_back = records_back + ((cancel_tag >= tag_t'(NP_BASE)) ? 3'd1 : 3'd2);
    end
  end

  // HELD PIECES
  // The first piece holds the bound of the whole read, and each piece takes
  // one back. The last piece returns what an upper bound left over, and a
  // phantom read holds nothing.
  always_comb begin
    held_from = held_pieces;
    if (rd_take_info.first_piece) begin
      held_from = rd_take_phantom ? 9'd0 : rd_take_info.read_pieces;
    end
    held_after = (rd_take_info.last_piece || held_from == '0) ? 9'd0 : held_from - 9'd1;
    if (rd_take_np) begin
      held_after = held_pieces;
    end
    held_next = rd_take_valid ? held_after : held_pieces;
  end

  // ROOM
  // The take information comes from registers, so the room after a take is
  // worked out ahead, with and without a dropped copy and a write take, and
  // the late take and release strobes only select.
  logic       unfit_data;
  logic [1:0] records_less;

  assign unfit_data   = rel_unfit && rel_data;
  assign records_less = 2'(wr_take) + 2'(unfit_data);

  always_comb begin
    room_dw_kept  = room_dw + room_dw_t'(returned_q);
    room_dw_taken = room_dw_kept + room_dw_t'({held_pieces, 5'd0}) - room_dw_t'({held_after, 5'd0});
    if (!rd_take_phantom) begin
      room_dw_taken = room_dw_taken - room_dw_t'(rd_take_info.length);
    end
    if (unfit_data) begin
      room_dw_next = rd_take_valid ? room_dw_taken - room_dw_t'(rel_length)
                                   : room_dw_kept - room_dw_t'(rel_length);
    end else begin
      room_dw_next = rd_take_valid ? room_dw_taken : room_dw_kept;
    end

    room_records_kept  = room_records + room_records_t'(records_back_q);
    room_records_taken = room_records_kept + room_records_t'({held_pieces, 1'b0}) -
                         room_records_t'({held_after, 1'b0});
    if (!rd_take_phantom) begin
      room_records_taken = room_records_taken - (rd_take_np ? room_records_t'(1) : room_records_t'(2));
    end
    case (records_less)
      2'd0: room_records_next = rd_take_valid ? room_records_taken : room_records_kept;
      2'd1: begin
        room_records_next = rd_take_valid ? room_records_taken - room_records_t'(1)
                                          : room_records_kept - room_records_t'(1);
      end
      default: begin
        room_records_next = rd_take_valid ? room_records_taken - room_records_t'(2)
                                          : room_records_kept - room_records_t'(2);
      end
    endcase
  end

  // OFFER ROOM
  // A first piece follows a take only when the take ended its read, and such
  // a take leaves no piece held. The room after it is therefore worked out
  // without the piece count, to keep the take information short of the
  // registered compare.
  room_dw_t      offer_dw_ended;
  room_dw_t      offer_dw;
  room_records_t offer_records_ended;
  room_records_t offer_records;

  always_comb begin
    offer_dw_ended = room_dw_kept;
    if (!rd_take_np) begin
      offer_dw_ended = offer_dw_ended + room_dw_t'({held_pieces, 5'd0});
    end
    if (!rd_take_phantom) begin
      offer_dw_ended = offer_dw_ended - room_dw_t'(rd_take_info.length);
    end
    if (unfit_data) begin
      offer_dw = rd_take_valid ? offer_dw_ended - room_dw_t'(rel_length)
                               : room_dw_kept - room_dw_t'(rel_length);
    end else begin
      offer_dw = rd_take_valid ? offer_dw_ended : room_dw_kept;
    end

    offer_records_ended = room_records_kept;
    if (!rd_take_np) begin
      offer_records_ended = offer_records_ended + room_records_t'({held_pieces, 1'b0});
    end
    if (!rd_take_phantom) begin
      offer_records_ended = offer_records_ended - (rd_take_np ? room_records_t'(1) : room_records_t'(2));
    end
    case (records_less)
      2'd0: offer_records = rd_take_valid ? offer_records_ended : room_records_kept;
      2'd1: begin
        offer_records = rd_take_valid ? offer_records_ended - room_records_t'(1)
                                      : room_records_kept - room_records_t'(1);
      end
      default: begin
        offer_records = rd_take_valid ? offer_records_ended - room_records_t'(2)
                                      : room_records_kept - room_records_t'(2);
      end
    endcase
  end

  // RESERVED COUNTS
  // The rooms alone decide the offer. These counts are kept for the checks.
  logic          [RING_PTR_BITS-1:0] reserved_dw;
  record_count_t                     reserved_records;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_dw      <= '0;
      reserved_records <= '0;
    end else if (flush) begin
      reserved_dw      <= '0;
      reserved_records <= '0;
    end else begin
      reserved_dw      <= reserved_dw + reserved_add - returned_q;
      reserved_records <= reserved_records + record_count_t'(records_add) - record_count_t'(records_back_q);
    end
  end

  // ===========================================================================
  // STATE UPDATE
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated   <= '0;
      complete    <= '0;
      split       <= '0;
      sent        <= '0;
      quarantined <= '0;
      released    <= '0;
      life        <= '0;
      crosses     <= '0;
      np_write    <= '0;
      retry_left  <= '0;
      retried     <= '0;
      vendor_read <= '0;
      crs_vendor  <= '0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        lower[t] <= '0;
      end
      expired          <= '0;
      to_free          <= '1;
      returned_q       <= '0;
      records_back_q   <= '0;
      held_pieces      <= '0;
      room_dw          <= room_dw_t'(RESERVE_LIMIT);
      room_records     <= room_records_t'(RECORD_LIMIT);
      room_fits        <= 1'b0;
      quarantine_count <= '0;
      np_next_valid    <= 1'b0;
      np_next          <= '0;
      reissue_held     <= 1'b0;
      reissue_tag      <= '0;
    end else if (flush) begin
      allocated        <= '0;
      complete         <= '0;
      sent             <= '0;
      quarantined      <= '0;
      released         <= '0;
      expired          <= '0;
      to_free          <= '1;
      returned_q       <= '0;
      records_back_q   <= '0;
      held_pieces      <= '0;
      room_dw          <= room_dw_t'(RESERVE_LIMIT);
      room_records     <= room_records_t'(RECORD_LIMIT);
      room_fits        <= fits_pieces(room_dw_t'(RESERVE_LIMIT), room_records_t'(RECORD_LIMIT),
                                      rd_next_pieces);
      quarantine_count <= '0;
      np_next_valid    <= 1'b0;
      reissue_held     <= 1'b0;
    end else begin
      // take
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (take_each[t]) begin
          allocated[t] <= 1'b1;
          released[t]  <= 1'b0;
          complete[t]  <= 1'b0;
          split[t]     <= 1'b0;
          sent[t]      <= 1'b0;
          life[t]      <= !life[t];
          crosses[t]   <= take_fields.crosses;
          lower[t]     <= info.lower_address;
          to_free[t]   <= 1'b0;
        end
      end
      for (int n = 0; n < NP_TAGS; n++) begin
        if (take_each[NP_BASE+n]) begin
          np_write[n]    <= info.kind == KIND_NP_WRITE;
          retry_left[n]  <= info.is_config && settings.crs_retry_count != '0 &&
                            !(info.vendor_id && settings.crs_visible);
          retried[n]     <= 1'b0;
          vendor_read[n] <= info.vendor_id;
          crs_vendor[n]  <= info.vendor_id && settings.crs_visible;
        end
      end
      if (collect) begin
        to_free[collect_tag] <= 1'b0;
      end

      // sent
      if (np_sent_valid) begin
        sent[sent_tag] <= 1'b1;
      end

      // release
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (accept_each[t]) begin
          if (rel_crs_retry) begin
            sent[t] <= 1'b0;
          end else begin
            released[t] <= 1'b1;
            if (released[t]) begin
              split[t] <= 1'b1;
            end
            if (rel_completes) begin
              complete[t] <= 1'b1;
            end
          end
        end
      end
      if (rel_accept && rel_crs_retry) begin
        reissue_held <= 1'b1;
        reissue_tag  <= rel_tag;
      end
      if (reissue_held && reissue_ready) begin
        reissue_held <= 1'b0;
      end
      if (retry_update) begin
        retry_left[retry_index] <= retry_still_left &&
                                   !(vendor_read[retry_index] && settings.crs_visible);
        retried[retry_index]    <= 1'b1;
        crs_vendor[retry_index] <= vendor_read[retry_index] && settings.crs_visible;
      end

      // finished tags
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (free_now[t]) begin
          allocated[t]   <= 1'b0;
          quarantined[t] <= 1'b0;
          expired[t]     <= 1'b0;
          to_free[t]     <= 1'b1;
        end
        if (quarantine_now[t]) begin
          quarantined[t] <= 1'b1;
        end
        if (expire_now[t]) begin
          expired[t] <= 1'b1;
        end
        // Sent after the timeout, so the completion may still come. Each tag
        // checks its own free event, which keeps the release decision off a
        // select by the sent tag.
        if (np_sent_valid && sent_tag == tag_t'(t) && expired[t] && !free_now[t]) begin
          expired[t]     <= 1'b0;
          quarantined[t] <= 1'b1;
        end
      end

      quarantine_count <= complete_valid ? count_released : count_kept;
      returned_q <= returned_dw;
      records_back_q <= records_back;
      held_pieces <= held_next;
      room_dw <= room_dw_next;
      room_records <= room_records_next;
      room_fits <= fits_pieces(offer_dw, offer_records, rd_next_pieces);

      // next NP tag
      np_next_valid <= 1'b0;
      for (int t = NUM_TAGS - 1; t >= int'(NP_BASE); t--) begin
        if ((to_free[t] || free_now[t]) && !(np_take && np_take_tag == tag_t'(t))) begin
          np_next_valid <= 1'b1;
          np_next       <= tag_t'(t);
        end
      end
    end
  end

  // ===========================================================================
  // QUERIES
  // ===========================================================================
  logic base0_write;
  logic base1_write;
  logic crs_vendor_q;

  // The Vendor ID mark changes only at a take or a re-issue, and the planner
  // decides only complete tags, so the registered read needs no bypass.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crs_vendor_q <= 1'b0;
    end else begin
      crs_vendor_q <= r_query_tag >= tag_t'(NP_BASE) && crs_vendor[np_index(r_query_tag)];
    end
  end

  assign r_crs_vendor = crs_vendor_q;

  assign base0_write = rel_accept && !rel_crs_retry && !rel_second && !flush;
  assign base1_write = rel_accept && !rel_crs_retry && rel_second && !flush;

  lrc_tag_table_query #(
      .CFG(CFG)
  ) u_query (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .complete   (complete),
      .split      (split),
      .take       (take),
      .take_tag   (take_tag),
      .take_fields(take_fields),
      .base0_write(base0_write),
      .base1_write(base1_write),
      .completes  (complete_valid),
      .rel_tag    (rel_tag),
      .rel_base   (rel_base),
      .r_query_tag(r_query_tag),
      .r_complete (r_complete),
      .r_is_config(r_is_config),
      .r_split    (r_split),
      .r_base0    (r_base0),
      .r_base1    (r_base1),
      .r_first_dw (r_first_dw),
      .r_length   (r_length),
      .b_query_tag(b_query_tag),
      .b_complete (b_complete)
  );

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

  // a tag is never handed out twice
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rd_take_valid && !rd_take_phantom && !rd_take_np |-> !allocated[free_head]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      np_take |-> !allocated[np_take_tag] && np_next_valid);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      collect |-> !allocated[collect_tag]);

  // memory reads hold the read tags, I/O and configuration requests the others
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      take |-> (info.kind == KIND_MEM_READ) == (take_tag < tag_t'(NP_BASE)));

  // released data follows the previous release in the ring
  localparam ring_ptr_t PTR_MASK = ring_ptr_t'((1 << (POS_BITS + 1)) - 1);
  logic [RING_PTR_BITS-1:0] expected_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_pos <= '0;
    end else if (flush) begin
      expected_pos <= '0;
    end else if (rel_take && rel_data && !rel_crs_retry) begin
      expected_pos <= (cpl_release.ring_pos + RING_PTR_BITS'(rel_length)) & PTR_MASK;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rel_take && rel_data && !rel_crs_retry |-> cpl_release.ring_pos == expected_pos);

  // ring space and records
  logic read_piece;

  assign read_piece = rd_take_valid && !rd_take_np;

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      reserved_dw <= RING_PTR_BITS'(RING_DW));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      reserved_records <= record_count_t'(RECORDS));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      int'(room_dw) == RESERVE_LIMIT - int'(reserved_dw) - int'({held_pieces, 5'd0}));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      int'(room_records) == RECORD_LIMIT - int'(reserved_records) - int'({held_pieces, 1'b0}));

  // The registered compare is that of the piece on offer, from the second
  // cycle after reset, and a first piece leaves only with room for its read.
  logic fits_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fits_known <= 1'b0;
    end else begin
      fits_known <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fits_known |-> room_fits == fits_pieces(room_dw, room_records,
          rd_take_info.first_piece ? rd_take_info.read_pieces : 9'd0));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      read_piece && rd_take_info.first_piece && !rd_take_phantom |->
      fits_pieces(room_dw, room_records, rd_take_info.read_pieces));

  // a read starts after the last piece of the one before, and never takes
  // more pieces than it reserved
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      read_piece && rd_take_info.first_piece |-> held_pieces == '0);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      read_piece && !rd_take_info.first_piece && !rd_take_phantom |-> held_pieces != '0);

  // a completing tag used no more records than it reserved
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rel_accept && rel_completes && !rel_crs_retry |->
      2'(released[rel_tag]) + 2'(rel_data) <= ((rel_tag >= tag_t'(NP_BASE)) ? 2'd1 : 2'd2));

  // Returns reach the counts up to four cycles after the last tag is freed.
  logic       idle;
  logic [2:0] idle_cycles;

  assign idle = allocated == '0 && held_pieces == '0 && records_empty && !record_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cycles <= '0;
    end else if (!idle) begin
      idle_cycles <= '0;
    end else if (idle_cycles != 3'd4) begin
      idle_cycles <= idle_cycles + 3'd1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      idle && idle_cycles == 3'd4 |-> reserved_dw == '0 && reserved_records == '0);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      r_consume_valid |-> allocated[r_consume_tag]);

  // the registered release tag is the tag of the release
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rel_take |-> tag_index(cpl_release.hdr.tag) == rel_tag);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      take |-> take_each == NUM_TAGS'(1) << take_tag);

  // a tag is never taken and released in one cycle
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(take && rel_accept && take_tag == rel_tag));

  // only non-posted tags are re-issued after CRS
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rel_accept && rel_crs_retry |-> rel_tag >= tag_t'(NP_BASE));
`endif

endmodule
