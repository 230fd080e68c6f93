// Tags that end in a cycle: answers, timeouts, a quarantine-ending release and a cancel.
module lrc_tag_table_finish
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // answers and timeouts of the engines
    input  logic                      r_consume_valid,
    input  logic [TAG_INDEX_BITS-1:0] r_consume_tag,
    input  logic                      r_timeout_valid,
    input  logic [TAG_INDEX_BITS-1:0] r_timeout_tag,
    input  logic                      r_walk_timeout_valid,
    input  logic [TAG_INDEX_BITS-1:0] r_walk_timeout_tag,
    input  logic                      b_consume_valid,
    input  logic [TAG_INDEX_BITS-1:0] b_consume_tag,
    input  logic                      b_timeout_valid,
    input  logic [TAG_INDEX_BITS-1:0] b_timeout_tag,
    // tag flags and the events of this cycle
    input  logic [  CFG.num_tags-1:0] complete,
    input  logic [  CFG.num_tags-1:0] sent,
    input  logic [  CFG.num_tags-1:0] quarantined,
    input  logic                      rel_accept,
    input  logic                      rel_completes,
    input  logic [TAG_INDEX_BITS-1:0] rel_tag,
    input  logic                      np_sent_valid,
    input  logic [TAG_INDEX_BITS-1:0] sent_tag,
    input  logic                      cancel_ok,
    input  logic [TAG_INDEX_BITS-1:0] cancel_tag,
    // what ends
    output logic [  CFG.num_tags-1:0] free_now,
    output logic                      sent_freed,         // the sent tag ends, without the release of this cycle
    output logic [  CFG.num_tags-1:0] quarantine_now,
    output logic [  CFG.num_tags-1:0] expire_now,
    output logic [               2:0] quarantine_added,   // without the release of this cycle
    output logic                      quarantine_undone,  // one of them, when the release completes its tag
    output logic                      rel_frees           // the release frees its tag when it completes it
);

  localparam int unsigned ENDS = 5;
  localparam int unsigned FREE_SLOTS = ENDS + 2;

  typedef logic [TAG_INDEX_BITS-1:0] tag_t;

  typedef struct packed {
    logic valid;
    tag_t tag;
    logic timeout;
  } finish_t;

  // ===========================================================================
  // SLOTS
  // ===========================================================================
  // Up to five tags end in one cycle: three from R, one from B, and a release
  // or cancel.
  finish_t [      ENDS-1:0] finish;
  logic    [FREE_SLOTS-1:0] slot_free;
  tag_t    [FREE_SLOTS-1:0] end_tag;
  logic    [      ENDS-1:0] slot_quarantine;

  assign finish[0] = '{valid: r_consume_valid, tag: r_consume_tag, timeout: 1'b0};
  assign finish[1] = '{valid: r_timeout_valid, tag: r_timeout_tag, timeout: 1'b1};
  assign finish[2] = '{valid: b_consume_valid, tag: b_consume_tag, timeout: 1'b0};
  assign finish[3] = '{valid: b_timeout_valid, tag: b_timeout_tag, timeout: 1'b1};
  assign finish[4] = '{valid: r_walk_timeout_valid, tag: r_walk_timeout_tag, timeout: 1'b1};

  // The release decision comes late in the cycle, so every slot is decided
  // without it first, and a release that completes a timed-out tag only turns
  // its quarantine or expiry into a free at the end. A tag sent in its
  // timeout cycle counts as sent, because lrc_tx_tl can no longer cancel it.
  logic [ENDS-1:0] slot_expire;
  logic [ENDS-1:0] rel_same;  // a timeout of the released tag
  logic            rel_done;

  always_comb begin
    slot_free       = '0;
    end_tag         = '0;
    slot_quarantine = '0;
    slot_expire     = '0;
    rel_same        = '0;
    for (int f = 0; f < ENDS; f++) begin
      end_tag[f]  = finish[f].tag;
      rel_same[f] = finish[f].valid && finish[f].timeout && rel_tag == finish[f].tag;
      if (finish[f].valid) begin
        if (!finish[f].timeout || complete[finish[f].tag]) begin
          slot_free[f] = 1'b1;
        end else if (sent[finish[f].tag] || (np_sent_valid && sent_tag == finish[f].tag)) begin
          slot_quarantine[f] = 1'b1;
        end else begin
          slot_expire[f] = 1'b1;
        end
      end
    end
    end_tag[ENDS]     = rel_tag;
    slot_free[ENDS]   = 1'b0;
    end_tag[ENDS+1]   = cancel_tag;
    slot_free[ENDS+1] = cancel_ok;
  end

  assign rel_done  = rel_accept && rel_completes;
  assign rel_frees = rel_same != '0 || quarantined[rel_tag];

  // ===========================================================================
  // PER TAG
  // ===========================================================================
  logic [CFG.num_tags-1:0] free_early;
  logic [CFG.num_tags-1:0] quarantine_early;
  logic [CFG.num_tags-1:0] expire_early;
  logic [CFG.num_tags-1:0] rel_one;

  always_comb begin
    free_early       = '0;
    quarantine_early = '0;
    expire_early     = '0;
    rel_one          = '0;
    for (int f = 0; f < FREE_SLOTS; f++) begin
      if (slot_free[f]) begin
        free_early[end_tag[f]] = 1'b1;
      end
    end
    for (int f = 0; f < ENDS; f++) begin
      if (slot_quarantine[f]) begin
        quarantine_early[end_tag[f]] = 1'b1;
      end
      if (slot_expire[f]) begin
        expire_early[end_tag[f]] = 1'b1;
      end
    end
    rel_one[rel_tag] = 1'b1;
  end

  always_comb begin
    for (int t = 0; t < CFG.num_tags; t++) begin
      free_now[t]       = free_early[t] || (rel_done && rel_frees && rel_one[t]);
      quarantine_now[t] = quarantine_early[t] && !(rel_done && rel_one[t]);
      expire_now[t]     = expire_early[t] && !(rel_done && rel_one[t]);
    end
  end

  // The sent tag is compared with the slots, not picked from the per-tag
  // frees, to keep a select over every tag off the quarantine count.
  always_comb begin
    sent_freed = 1'b0;
    for (int f = 0; f < FREE_SLOTS; f++) begin
      if (slot_free[f] && end_tag[f] == sent_tag) begin
        sent_freed = 1'b1;
      end
    end
  end

  assign quarantine_added  = 3'($countones(slot_quarantine));
  assign quarantine_undone = (slot_quarantine & rel_same) != '0;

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

  // The quarantine count adds the slots, not the tags: two slots never
  // quarantine one tag.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_quarantine[1] && slot_quarantine[3] |-> end_tag[1] != end_tag[3]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_quarantine[4] && slot_quarantine[3] |-> end_tag[4] != end_tag[3]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_quarantine[4] && slot_quarantine[1] |-> end_tag[4] != end_tag[1]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !slot_quarantine[0] && !slot_quarantine[2]);

  // A tag freed by an answer is complete, so its missing DWs were returned
  // already. A timeout frees only a tag that is complete by then.
  for (genvar f = 0; f < ENDS; f++) begin : g_free_complete
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        slot_free[f] |-> complete[end_tag[f]] || (rel_accept && rel_tag == end_tag[f] && rel_completes));
  end
`endif

endmodule
