// Tag table: tag pools, completion checks, releases, quarantine and completion ring accounting.
module lrc_tag_table
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Bus numbers, tag mode and retry count are read, link_reset of drain.
    input  settings_t                         settings,
    input  drain_t                            drain,
    // verilator lint_on UNUSEDSIGNAL
    // free tags and takes from lrc_axi_out
    output logic                              rd_tag_valid,
    output logic         [TAG_INDEX_BITS-1:0] rd_tag,
    output logic                              np_tag_valid,
    output logic         [TAG_INDEX_BITS-1:0] np_tag,
    input  logic                              rd_take_valid,
    input  logic                              rd_take_np,
    input  logic                              rd_take_phantom,
    input  tag_info_t                         rd_take_info,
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
    output logic                              reissue_valid,
    input  logic                              reissue_ready,
    output logic         [TAG_INDEX_BITS-1:0] reissue_tag,
    // tag state for the answer engines
    input  logic         [TAG_INDEX_BITS-1:0] r_query_tag,
    output logic                              r_complete,
    output logic         [               2:0] r_status,
    output logic                              r_is_config,
    output logic                              r_split,
    output logic         [              12:0] r_base0,
    output logic         [              12:0] r_base1,
    output logic         [               4:0] r_first_dw,
    output logic         [               5:0] r_length,
    input  logic         [TAG_INDEX_BITS-1:0] b_query_tag,
    output logic                              b_complete,
    output logic         [               2:0] b_status,
    input  logic                              r_consume_valid,
    input  logic         [TAG_INDEX_BITS-1:0] r_consume_tag,
    input  logic                              r_timeout_valid,
    input  logic         [TAG_INDEX_BITS-1:0] r_timeout_tag,
    input  logic                              b_consume_valid,
    input  logic         [TAG_INDEX_BITS-1:0] b_consume_tag,
    input  logic                              b_timeout_valid,
    input  logic         [TAG_INDEX_BITS-1:0] b_timeout_tag,
    output logic                              complete_valid,
    output logic         [TAG_INDEX_BITS-1:0] complete_tag,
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
  localparam int unsigned RECORDS = 4 * NUM_TAGS;  // see the bound in the unit document
  localparam int unsigned RECORD_BITS = $clog2(RECORDS);
  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = (NUM_TAGS + GROUP - 1) / GROUP;
  localparam int unsigned GROUP_BITS = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam logic [RING_PTR_BITS-1:0] RESERVE_LIMIT = RING_PTR_BITS'(RING_DW - 2 * BLOCK_DW);

  typedef logic [TAG_INDEX_BITS-1:0] tag_t;

  // verilator lint_off UNUSEDSIGNAL
  // The prefix is checked apart, in tag_prefix_ok.
  function automatic tag_t tag_index(input logic [TAG_BITS-1:0] wire_tag);
    return tag_t'(wire_tag);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // A wire tag names a tag of ours only with the prefix that the 10-bit mode sets.
  function automatic logic tag_prefix_ok(input logic [TAG_BITS-1:0] wire_tag, input logic ten_bit);
    logic [TAG_BITS-1:0] upper;
    upper = wire_tag >> TAG_INDEX_BITS;
    return ten_bit ? (upper == TAG_BITS'(1 << (8 - TAG_INDEX_BITS))) : (upper == '0);
  endfunction

  // ===========================================================================
  // TAG STATE
  // ===========================================================================
  // Flags that every cycle looks at for many tags stay in flops. Fields read
  // by tag number go to register files, except the few that a release or a
  // cancel must see in its own cycle.
  localparam int unsigned NP_INDEX_BITS = (NP_TAGS > 1) ? $clog2(NP_TAGS) : 1;

  typedef logic [NP_INDEX_BITS-1:0] np_index_t;

  logic allocated[NUM_TAGS];
  request_kind_e kind[NUM_TAGS];
  logic is_config[NUM_TAGS];
  logic [6:0] lower[NUM_TAGS];
  logic [5:0] length[NUM_TAGS];
  logic released[NUM_TAGS];  // first completion released
  logic complete[NUM_TAGS];
  logic [2:0] status[NUM_TAGS];
  logic split[NUM_TAGS];
  logic [5:0] arrived_dw[NUM_TAGS];
  logic sent[NUM_TAGS];
  logic quarantined[NUM_TAGS];
  logic life[NUM_TAGS];  // flips at every take, kept in the tag's records
  logic [7:0] retries[NP_TAGS];
  logic [NUM_TAGS-1:0] expired;
  logic [NUM_TAGS-1:0] to_free;

  assign tag_expired = expired;

  // Non-posted tags are the last NP_TAGS, so their low bits number them.
  function automatic np_index_t np_index(input tag_t tag);
    return np_index_t'(tag - tag_t'(NP_BASE));
  endfunction

  // ===========================================================================
  // FREE READ TAGS
  // ===========================================================================
  // Freed read tags are collected from to_free in two registered steps
  // (group, then bit), so no cycle searches all tags at once.
  logic [    GROUPS-1:0] group_any;
  logic                  group_found;
  logic [GROUP_BITS-1:0] group_pick;
  logic                  collect;
  tag_t                  collect_tag;
  logic                  free_in_ready;
  logic                  free_out_valid;
  logic                  free_pop;
  tag_t                  free_head;
  logic                  flush;

  assign flush = drain.link_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_any   <= '0;
      group_found <= 1'b0;
      group_pick  <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        group_any[g] <= 1'b0;
        for (int b = 0; b < GROUP; b++) begin
          if (g * GROUP + b < int'(READ_TAGS) && to_free[g*GROUP+b]) begin
            group_any[g] <= 1'b1;
          end
        end
      end
      group_found <= 1'b0;
      for (int g = GROUPS - 1; g >= 0; g--) begin
        if (group_any[g]) begin
          group_found <= 1'b1;
          group_pick  <= GROUP_BITS'(g);
        end
      end
    end
  end

  always_comb begin
    collect     = 1'b0;
    collect_tag = '0;
    for (int b = GROUP - 1; b >= 0; b--) begin
      if (int'(group_pick) * GROUP + b < int'(READ_TAGS) &&
          to_free[int'(group_pick)*GROUP+b] && group_found && free_in_ready && !flush) begin
        collect     = 1'b1;
        collect_tag = tag_t'(int'(group_pick) * GROUP + b);
      end
    end
  end

  lrc_fifo #(
      .T    (tag_t),
      .DEPTH(READ_TAGS)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (collect),
      .in_ready (free_in_ready),
      .in_data  (collect_tag),
      .out_valid(free_out_valid),
      .out_ready(free_pop),
      .out_data (free_head),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Ring space is reserved per tag before its read leaves.
  logic [RING_PTR_BITS-1:0] reserved_dw;

  assign rd_tag_valid = free_out_valid && reserved_dw <= RESERVE_LIMIT && !flush;
  assign rd_tag       = free_head;
  assign free_pop     = rd_take_valid && !rd_take_np && !rd_take_phantom;

  // NP pool: eight tags, next free one registered
  logic np_take;
  tag_t np_take_tag;
  logic np_next_valid;
  tag_t np_next;

  assign np_take      = (rd_take_valid && rd_take_np) || (wr_take_valid && !wr_take_discard);
  assign np_take_tag  = np_next;
  assign np_tag_valid = np_next_valid && !flush;
  assign np_tag       = np_next;

  // taken tag and what it was taken for
  logic      take;
  tag_t      take_tag;
  // verilator lint_off UNUSEDSIGNAL
  // The beat count belongs to the answer side.
  tag_info_t info;
  // verilator lint_on UNUSEDSIGNAL

  assign take     = (rd_take_valid && !rd_take_phantom) || (wr_take_valid && !wr_take_discard);
  assign take_tag = (wr_take_valid && !wr_take_discard) || rd_take_np ? np_take_tag : free_head;
  assign info     = (wr_take_valid && !wr_take_discard) ? wr_take_info : rd_take_info;

  // ===========================================================================
  // REQUEST FIELDS
  // ===========================================================================
  // Written once per take, with the lookup's piece shapes worked out ahead.
  // Three copies serve the lookups and one the read engine.
  localparam int unsigned FIELD_COPIES = 4;
  localparam int unsigned R_COPY = 3;

  typedef struct packed {
    request_kind_e kind;
    logic          is_config;
    logic [6:0]    lower;
    logic [7:0]    byte_count;
    logic [5:0]    length;
    logic          crosses;        // a memory read cut at the 64-byte boundary
    logic [5:0]    first_length;   // DW up to the boundary
    logic [7:0]    second_count;   // byte count of the second piece
    logic [5:0]    second_length;
  } fields_t;

  fields_t                    take_fields;
  tag_t    [FIELD_COPIES-1:0] field_read_tag;
  logic    [FIELD_COPIES-1:0] field_read;
  fields_t [FIELD_COPIES-1:0] field_data;

  always_comb begin
    logic [7:0] reach;
    take_fields.kind          = info.kind;
    take_fields.is_config     = info.is_config;
    take_fields.lower         = info.lower_address;
    take_fields.byte_count    = info.byte_count;
    take_fields.length        = (info.kind == KIND_NP_WRITE) ? 6'd0 : info.length;
    reach                     = {1'b0, info.lower_address} + info.byte_count;
    take_fields.crosses       = !info.lower_address[6] && reach > 8'd64;
    take_fields.first_length  = 6'd16 - {2'b00, info.lower_address[5:2]};
    take_fields.second_count  = reach - 8'd64;
    take_fields.second_length = info.length - take_fields.first_length;
  end

  for (genvar copy = 0; copy < FIELD_COPIES; copy++) begin : g_fields
    lrc_regfile #(
        .WIDTH($bits(fields_t)),
        .DEPTH(NUM_TAGS)
    ) u_fields (
        .clk       (clk),
        .rst_n     (rst_n),
        .write     (take),
        .write_addr(take_tag),
        .write_data(take_fields),
        .read      (field_read[copy]),
        .read_addr (field_read_tag[copy]),
        .read_data (field_data[copy])
    );
  end

  // ===========================================================================
  // COMPLETION LOOKUP
  // ===========================================================================
  // A lookup changes no state. lrc_rx_tl looks a completion up before its
  // verdict, so a rolled-back copy and its replay must get the same answer.
  // Progress is taken from releases only and checked again at the release.
  // The flags are sampled with the field read, and the answer is formed from
  // both registers in the next cycle.
  cpl_lookup_t [2:0] lookup_q;
  logic        [2:0] outstanding_q;
  logic        [2:0] released_q;

  for (genvar slot = 0; slot < 3; slot++) begin : g_lookup_read
    assign field_read[slot]     = cpl_lookup[slot].valid;
    assign field_read_tag[slot] = tag_index(cpl_lookup[slot].tag);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q      <= '0;
      outstanding_q <= '0;
      released_q    <= '0;
    end else begin
      for (int s = 0; s < 3; s++) begin
        tag_t lookup_tag;
        lookup_tag = tag_index(cpl_lookup[s].tag);
        lookup_q[s]      <= cpl_lookup[s];
        outstanding_q[s] <= allocated[lookup_tag] && sent[lookup_tag] && !complete[lookup_tag];
        released_q[s]    <= released[lookup_tag];
      end
    end
  end

  always_comb begin
    cpl_match = '0;
    for (int s = 0; s < 3; s++) begin
      logic        first_piece;
      logic        second_piece;
      // verilator lint_off UNUSEDSIGNAL
      // valid is read through cpl_match, and is_config is not looked at
      cpl_lookup_t l;
      fields_t     f;
      // verilator lint_on UNUSEDSIGNAL
      l = lookup_q[s];
      f = field_data[s];
      first_piece = !released_q[s] && l.lower_address == f.lower &&
                    l.byte_count == 12'(f.byte_count);
      second_piece = f.crosses && l.lower_address == 7'h40 && l.byte_count == 12'(f.second_count) &&
                     l.length == 11'(f.second_length);
      cpl_match[s].valid = l.valid;
      if (l.valid && tag_prefix_ok(
              l.tag, settings.ten_bit_tag_enable
          ) && outstanding_q[s] && l.requester_id == settings.requester_id) begin
        if (l.cpl_status != CPL_SC) begin
          cpl_match[s].expected = 1'b1;
          cpl_match[s].last     = 1'b1;
        end else if (f.kind != KIND_MEM_READ) begin
          // Byte Count is not checked for a write's completion, because it
          // carries no data and some completers leave the field zero.
          cpl_match[s].expected = (f.kind == KIND_NP_WRITE || l.byte_count == 12'd4) &&
                                  l.lower_address == '0 &&
                                  l.length == ((f.kind == KIND_NP_READ) ? 11'd1 : 11'd0);
          cpl_match[s].last = 1'b1;
        end else if (first_piece && l.length == 11'(f.length)) begin
          cpl_match[s].expected = 1'b1;
          cpl_match[s].last     = 1'b1;
        end else if (first_piece && f.crosses && l.length == 11'(f.first_length)) begin
          cpl_match[s].expected = 1'b1;
        end else if (second_piece) begin
          cpl_match[s].expected = 1'b1;
          cpl_match[s].last     = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // RELEASE
  // ===========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // A release is known by tag, status, type, length and lower address.
  tlp_hdr_t        rel_hdr;
  // verilator lint_on UNUSEDSIGNAL
  tag_t            rel_tag;
  logic            rel_take;
  logic            rel_second;
  logic            rel_data;
  logic            rel_completes;
  logic            rel_crs_retry;
  logic     [12:0] rel_base;
  logic     [ 2:0] rel_status;  // EP is kept as CA, so that the tag is answered SLVERR
  logic     [ 5:0] rel_length;
  logic            rel_discard;  // the tag timed out: the data is dropped at once
  logic            rel_fits;
  logic            rel_accept;  // a fitting release changes the tag
  logic            rel_unfit;
  logic            reissue_held;

  assign rel_hdr = cpl_release.hdr;
  assign rel_tag = tag_index(rel_hdr.tag);
  assign cpl_release_ready = rst_n && !reissue_held;
  assign rel_take = cpl_release_valid && cpl_release_ready;
  assign rel_second = released[rel_tag];
  assign rel_length = 6'(hdr_length_dw(rel_hdr.length));
  assign rel_data = rel_hdr.cpl_status == CPL_SC && hdr_has_data(
      rel_hdr.fmt_type
  ) && kind[rel_tag] != KIND_NP_WRITE;
  // A second copy of a piece passes lookup while the first is not yet
  // released. It is caught here against the released progress and dropped.
  assign rel_fits          = allocated[rel_tag] && sent[rel_tag] && !complete[rel_tag] &&
                             (rel_hdr.cpl_status != CPL_SC || kind[rel_tag] != KIND_MEM_READ ||
                              (released[rel_tag] ? rel_hdr.lower_address == 7'h40
                                                 : rel_hdr.lower_address == lower[rel_tag]));
  assign rel_accept = rel_take && rel_fits;
  assign rel_unfit = rel_take && !rel_fits;
  assign rel_crs_retry     = rel_fits && rel_hdr.cpl_status == CPL_CRS && is_config[rel_tag] &&
                             retries[np_index(
      rel_tag
  )] < settings.crs_retry_count && !quarantined[rel_tag] && !drain.drain;
  assign rel_completes     = !rel_crs_retry &&
                             (rel_hdr.cpl_status != CPL_SC || !rel_data ||
                              arrived_dw[rel_tag] + rel_length >= length[rel_tag]);
  assign rel_status = rel_hdr.ep ? CPL_CA : rel_hdr.cpl_status;
  assign rel_base = 13'(cpl_release.ring_pos) - (rel_second ? 13'd16 : 13'(lower[rel_tag][6:2]));
  assign rel_discard       = quarantined[rel_tag] ||
                             (r_timeout_valid && r_timeout_tag == rel_tag) ||
                             (b_timeout_valid && b_timeout_tag == rel_tag);

  // tags completed by a release, for the read ticket slots
  always_comb begin
    complete_valid = rel_accept && rel_completes;
    complete_tag   = rel_tag;
  end

  assign reissue_valid = reissue_held;

  // ===========================================================================
  // ARRIVAL RECORDS AND RING SPACE
  // ===========================================================================
  // One record per completion with data, in arrival order, holding its tag
  // and the life of the tag. The free pointer moves over the oldest record
  // once its data is no longer wanted: the tag was freed, taken again or
  // quarantined, or the record was dropped as it came.
  typedef struct packed {
    tag_t       tag;
    logic       life;
    logic [5:0] length;
    logic       dropped;
  } record_t;

  logic    [    RECORD_BITS:0] record_head;
  logic    [    RECORD_BITS:0] record_tail;
  logic    [  RECORD_BITS-1:0] record_head_next;
  logic                        record_push;
  record_t                     record_in;
  record_t                     record_read;
  record_t                     record_bypass;
  logic                        record_bypass_valid;
  record_t                     record_at_head;
  logic                        record_pop;
  logic    [              5:0] record_pop_length;
  logic    [RING_PTR_BITS-1:0] free_ptr;

  assign record_push = rel_take && rel_data && !rel_crs_retry;
  assign record_in = '{
          tag: rel_tag,
          life: life[rel_tag],
          length: rel_length,
          dropped: rel_discard || rel_unfit
      };
  assign record_head_next = flush ? '0 : record_head[RECORD_BITS-1:0] + RECORD_BITS'(record_pop);

  lrc_regfile #(
      .WIDTH($bits(record_t)),
      .DEPTH(RECORDS)
  ) u_records (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (record_push && !flush),
      .write_addr(record_tail[RECORD_BITS-1:0]),
      .write_data(record_in),
      .read      (1'b1),
      .read_addr (record_head_next),
      .read_data (record_read)
  );

  // A record written in the cycle it is read arrives through the bypass.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_bypass_valid <= 1'b0;
      record_bypass       <= '0;
    end else begin
      record_bypass_valid <= record_push && !flush &&
          record_tail[RECORD_BITS-1:0] == record_head_next;
      record_bypass <= record_in;
    end
  end

  assign record_at_head = record_bypass_valid ? record_bypass : record_read;
  assign record_pop = record_head != record_tail &&
                      (record_at_head.dropped || !allocated[record_at_head.tag] ||
                       quarantined[record_at_head.tag] ||
                       life[record_at_head.tag] != record_at_head.life);
  assign record_pop_length = record_at_head.length;
  assign cpl_ring_free_ptr = free_ptr;

  // ===========================================================================
  // FINISH EVENTS
  // ===========================================================================
  // Up to four tags end in one cycle: two from R, one from B, and a release
  // or cancel.
  typedef struct packed {
    logic valid;
    tag_t tag;
    logic timeout;
  } finish_t;

  finish_t [3:0] finish;

  assign finish[0] = '{valid: r_consume_valid, tag: r_consume_tag, timeout: 1'b0};
  assign finish[1] = '{valid: r_timeout_valid, tag: r_timeout_tag, timeout: 1'b1};
  assign finish[2] = '{valid: b_consume_valid, tag: b_consume_tag, timeout: 1'b0};
  assign finish[3] = '{valid: b_timeout_valid, tag: b_timeout_tag, timeout: 1'b1};

  localparam int unsigned FREE_SLOTS = 6;

  logic [     NUM_TAGS-1:0] free_now;
  logic [     NUM_TAGS-1:0] quarantine_now;
  logic [     NUM_TAGS-1:0] expire_now;
  logic [   FREE_SLOTS-1:0] slot_free;
  tag_t [   FREE_SLOTS-1:0] end_tag;
  logic [              3:0] slot_quarantine;
  logic [RING_PTR_BITS-1:0] returned_dw;
  logic [RING_PTR_BITS-1:0] returned_q;  // returns count a cycle late, which only holds tags back
  logic [RING_PTR_BITS-1:0] reserved_add;
  logic [              6:0] rel_reach;
  logic                     cancel_ok;
  tag_t                     cancel_tag;
  tag_t                     sent_tag;

  assign cancel_tag = tag_index(np_cancel_tag);
  assign sent_tag   = tag_index(np_sent_tag);
  assign cancel_ok  = np_cancel_valid && expired[cancel_tag];

  // Tags that end this cycle, in six slots. A tag sent in its timeout cycle
  // counts as sent, because lrc_tx_tl can no longer cancel it.
  always_comb begin
    slot_free       = '0;
    end_tag         = '0;
    slot_quarantine = '0;
    expire_now      = '0;
    for (int f = 0; f < 4; f++) begin
      end_tag[f] = finish[f].tag;
      if (finish[f].valid) begin
        if (!finish[f].timeout || complete[finish[f].tag] ||
            (rel_accept && rel_tag == finish[f].tag && rel_completes)) begin
          slot_free[f] = 1'b1;
        end else if (sent[finish[f].tag] || (np_sent_valid && sent_tag == finish[f].tag)) begin
          slot_quarantine[f] = 1'b1;
        end else begin
          expire_now[finish[f].tag] = 1'b1;
        end
      end
    end
    end_tag[4]   = rel_tag;
    slot_free[4] = rel_accept && quarantined[rel_tag] && rel_completes;
    end_tag[5]   = cancel_tag;
    slot_free[5] = cancel_ok;
  end

  always_comb begin
    free_now       = '0;
    quarantine_now = '0;
    for (int f = 0; f < FREE_SLOTS; f++) begin
      if (slot_free[f]) begin
        free_now[end_tag[f]] = 1'b1;
      end
    end
    for (int f = 0; f < 4; f++) begin
      if (slot_quarantine[f]) begin
        quarantine_now[end_tag[f]] = 1'b1;
      end
    end
  end

  // DWs reserved but never to arrive return when the tag completes, or at
  // the cancel of a tag that was never sent. Every other end finds a
  // complete tag, so the finish slots read no lengths.
  always_comb begin
    rel_reach   = 7'(arrived_dw[rel_tag]) + 7'(rel_data ? rel_length : 6'd0);
    returned_dw = '0;
    if (rel_accept && rel_completes && 7'(length[rel_tag]) > rel_reach) begin
      returned_dw = RING_PTR_BITS'(7'(length[rel_tag]) - rel_reach);
    end
    if (cancel_ok) begin
      returned_dw = returned_dw + RING_PTR_BITS'(length[cancel_tag]);
    end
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

  // ===========================================================================
  // STATE UPDATE
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        allocated[t]   <= 1'b0;
        complete[t]    <= 1'b0;
        status[t]      <= CPL_SC;
        split[t]       <= 1'b0;
        sent[t]        <= 1'b0;
        quarantined[t] <= 1'b0;
        released[t]    <= 1'b0;
        arrived_dw[t]  <= '0;
        kind[t]        <= KIND_MEM_READ;
        is_config[t]   <= 1'b0;
        lower[t]       <= '0;
        length[t]      <= '0;
        life[t]        <= 1'b0;
      end
      for (int n = 0; n < NP_TAGS; n++) begin
        retries[n] <= '0;
      end
      expired          <= '0;
      to_free          <= '1;
      record_head      <= '0;
      record_tail      <= '0;
      free_ptr         <= '0;
      reserved_dw      <= '0;
      returned_q       <= '0;
      quarantine_count <= '0;
      np_next_valid    <= 1'b0;
      np_next          <= '0;
      reissue_held     <= 1'b0;
      reissue_tag      <= '0;
    end else if (flush) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        allocated[t]   <= 1'b0;
        complete[t]    <= 1'b0;
        sent[t]        <= 1'b0;
        quarantined[t] <= 1'b0;
        released[t]    <= 1'b0;
        arrived_dw[t]  <= '0;
      end
      expired          <= '0;
      to_free          <= '1;
      record_head      <= '0;
      record_tail      <= '0;
      free_ptr         <= '0;
      reserved_dw      <= '0;
      returned_q       <= '0;
      quarantine_count <= '0;
      np_next_valid    <= 1'b0;
      reissue_held     <= 1'b0;
    end else begin
      // take
      if (take) begin
        allocated[take_tag]  <= 1'b1;
        kind[take_tag]       <= info.kind;
        is_config[take_tag]  <= info.is_config;
        lower[take_tag]      <= info.lower_address;
        length[take_tag]     <= (info.kind == KIND_NP_WRITE) ? 6'd0 : info.length;
        released[take_tag]   <= 1'b0;
        complete[take_tag]   <= 1'b0;
        status[take_tag]     <= CPL_SC;
        split[take_tag]      <= 1'b0;
        arrived_dw[take_tag] <= '0;
        sent[take_tag]       <= 1'b0;
        life[take_tag]       <= !life[take_tag];
        to_free[take_tag]    <= 1'b0;
        if (take_tag >= tag_t'(NP_BASE)) begin
          retries[np_index(take_tag)] <= '0;
        end
      end
      if (collect) begin
        to_free[collect_tag] <= 1'b0;
      end

      // sent and cancelled
      if (np_sent_valid) begin
        sent[sent_tag] <= 1'b1;
      end

      // release
      if (rel_accept) begin
        if (rel_crs_retry) begin
          retries[np_index(rel_tag)] <= retries[np_index(rel_tag)] + 8'd1;
          sent[rel_tag]              <= 1'b0;
          reissue_held               <= 1'b1;
          reissue_tag                <= rel_tag;
        end else begin
          released[rel_tag] <= 1'b1;
          if (rel_second) begin
            split[rel_tag] <= 1'b1;
          end
          if (rel_data) begin
            arrived_dw[rel_tag] <= arrived_dw[rel_tag] + rel_length;
          end
          if (rel_hdr.cpl_status != CPL_SC || rel_hdr.ep) begin
            status[rel_tag] <= rel_status;
          end
          if (rel_completes) begin
            complete[rel_tag] <= 1'b1;
          end
        end
      end
      if (reissue_held && reissue_ready) begin
        reissue_held <= 1'b0;
      end

      // arrival records
      if (record_push) begin
        record_tail <= record_tail + 1'b1;
      end
      if (record_pop) begin
        record_head <= record_head + 1'b1;
        free_ptr    <= free_ptr + RING_PTR_BITS'(record_pop_length);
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
      end
      // sent after the timeout: the completion may still come
      if (np_sent_valid && expired[sent_tag] && !free_now[sent_tag]) begin
        expired[sent_tag]     <= 1'b0;
        quarantined[sent_tag] <= 1'b1;
      end

      quarantine_count <= quarantine_count + (TAG_INDEX_BITS + 1)'($countones(
          quarantine_now
      )) + (TAG_INDEX_BITS + 1)'(np_sent_valid && expired[sent_tag] && !free_now[sent_tag]) -
          (TAG_INDEX_BITS + 1)'(rel_accept && quarantined[rel_tag] && rel_completes);
      reserved_dw <= reserved_dw + reserved_add - returned_q;
      returned_q <= returned_dw;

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
  // The read engine names its tag one cycle ahead, and every answer is
  // registered. Changes made to that tag in the same cycle come through
  // bypass registers, because the register files return the old row then.
  logic    [12:0] base0_read;
  logic    [12:0] base1_read;
  logic           base0_write;
  logic           base1_write;
  logic           base0_hit;
  logic           base1_hit;
  logic    [12:0] base_bypass;
  logic           complete_q;
  logic           complete_hit;
  logic    [ 2:0] status_q;
  logic           status_hit;
  logic    [ 2:0] status_bypass;
  logic           split_q;
  logic           split_hit;
  logic           take_hit;
  // verilator lint_off UNUSEDSIGNAL
  // The read engine needs only some of the request fields.
  fields_t        r_fields;
  // verilator lint_on UNUSEDSIGNAL

  assign base0_write = rel_accept && !rel_crs_retry && !rel_second && !flush;
  assign base1_write = rel_accept && !rel_crs_retry && rel_second && !flush;

  lrc_regfile #(
      .WIDTH(13),
      .DEPTH(NUM_TAGS)
  ) u_base0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (base0_write),
      .write_addr(rel_tag),
      .write_data(rel_base),
      .read      (1'b1),
      .read_addr (r_query_tag),
      .read_data (base0_read)
  );

  lrc_regfile #(
      .WIDTH(13),
      .DEPTH(NUM_TAGS)
  ) u_base1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (base1_write),
      .write_addr(rel_tag),
      .write_data(rel_base),
      .read      (1'b1),
      .read_addr (r_query_tag),
      .read_data (base1_read)
  );

  assign field_read[R_COPY]     = 1'b1;
  assign field_read_tag[R_COPY] = r_query_tag;
  assign r_fields               = field_data[R_COPY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q    <= 1'b0;
      status_q      <= CPL_SC;
      split_q       <= 1'b0;
      complete_hit  <= 1'b0;
      status_hit    <= 1'b0;
      split_hit     <= 1'b0;
      take_hit      <= 1'b0;
      base0_hit     <= 1'b0;
      base1_hit     <= 1'b0;
      base_bypass   <= '0;
      status_bypass <= CPL_SC;
    end else begin
      complete_q <= complete[r_query_tag];
      status_q <= status[r_query_tag];
      split_q <= split[r_query_tag];
      complete_hit <= rel_accept && rel_completes && rel_tag == r_query_tag;
      status_hit    <= rel_accept && !rel_crs_retry && (rel_hdr.cpl_status != CPL_SC || rel_hdr.ep) &&
          rel_tag == r_query_tag;
      split_hit <= base1_write && rel_tag == r_query_tag;
      take_hit <= take && take_tag == r_query_tag;
      base0_hit <= base0_write && rel_tag == r_query_tag;
      base1_hit <= base1_write && rel_tag == r_query_tag;
      base_bypass <= rel_base;
      status_bypass <= rel_status;
      if (flush) begin
        complete_q   <= 1'b0;
        complete_hit <= 1'b0;
        status_hit   <= 1'b0;
        split_hit    <= 1'b0;
        take_hit     <= 1'b0;
      end
    end
  end

  // A take and a release of one tag never meet in a cycle.
  assign r_complete  = complete_hit || (complete_q && !take_hit);
  assign r_status    = status_hit ? status_bypass : take_hit ? CPL_SC : status_q;
  assign r_split     = split_hit || (split_q && !take_hit);
  assign r_base0     = base0_hit ? base_bypass : base0_read;
  assign r_base1     = base1_hit ? base_bypass : base1_read;
  assign r_is_config = r_fields.is_config;
  assign r_first_dw  = r_fields.lower[6:2];
  assign r_length    = r_fields.length;
  assign b_complete  = complete[b_query_tag];
  assign b_status    = status[b_query_tag];

  // ===========================================================================
  // ERRORS
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err <= '0;
    end else begin
      // A completion that loses against its timeout is dropped and logged
      // like a copy that does not fit.
      err                         <= '0;
      err.set[ERR_UNEXPECTED_CPL] <= rel_unfit || (rel_accept && rel_discard);
      err.log_valid               <= rel_unfit || (rel_accept && rel_discard);
      err.log_kind                <= ERR_UNEXPECTED_CPL;
      err.log_hdr                 <= hdr_encode(cpl_release.hdr);
    end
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

  // a tag is never handed out twice
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rd_take_valid && !rd_take_phantom && !rd_take_np |-> !allocated[free_head]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      np_take |-> !allocated[np_take_tag] && np_next_valid);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      collect |-> !allocated[collect_tag]);

  // a dropped copy never ends a tag or a quarantine
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rel_unfit |-> !slot_free[4]);

  // released data follows the previous release in the ring
  logic [RING_PTR_BITS-1:0] expected_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_pos <= '0;
    end else if (flush) begin
      expected_pos <= '0;
    end else if (rel_take && rel_data && !rel_crs_retry) begin
      expected_pos <= cpl_release.ring_pos + RING_PTR_BITS'(rel_length);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rel_take && rel_data && !rel_crs_retry |-> cpl_release.ring_pos == expected_pos);

  // records never overrun
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (record_tail - record_head) <= (RECORD_BITS + 1)'(RECORDS));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      reserved_dw <= RING_PTR_BITS'(RING_DW));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      r_consume_valid |-> allocated[r_consume_tag]);

  // no record is written over one still in use
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      record_push |-> (record_tail - record_head) < (RECORD_BITS + 1)'(RECORDS));

  // A tag freed by an answer is complete, so its missing DWs were returned
  // already. A timeout frees only a tag that is complete by then.
  for (genvar f = 0; f < 4; f++) begin : g_free_complete
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        slot_free[f] |-> complete[end_tag[f]] || (rel_accept && rel_tag == end_tag[f] && rel_completes));
  end

  // a tag is never taken and released in one cycle
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(take && rel_accept && take_tag == rel_tag));

  // only non-posted tags are re-issued after CRS
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rel_accept && rel_crs_retry |-> rel_tag >= tag_t'(NP_BASE));
`endif

endmodule
