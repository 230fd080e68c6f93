// Input register and framing: TLP beats to packet-form chunks for the replay ring.
module lrc_dl_tx_frame
  import lrc_pkg::*;
#(
    parameter int unsigned POS_BITS = 14
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     kill,              // drain or link reset: drop input
    // TLPs from lrc_tx_tl
    input  logic                     tlp_valid,
    output logic                     tlp_ready,
    input  tlp_beat_t                tlp,
    // admission
    input  logic                     start_enable,      // new TLPs may start
    input  seq_t                     next_seq,
    input  logic      [POS_BITS-1:0] write_pos,         // ring position of the next DW
    input  logic      [POS_BITS-1:0] ring_free,         // free DWs in the ring
    input  logic                     outstanding_full,
    input  logic                     chunk_room,        // stream buffer takes a full chunk
    input  logic                     desc_room,
    input  logic                     index_busy,        // index port taken this cycle
    // chunk to the stream buffer, packet DW 0 at DW 0
    output logic                     chunk_valid,
    output beat_t                    chunk_data,
    output logic      [         4:0] chunk_count,
    output logic                     chunk_bad,
    // descriptor of a starting TLP
    output logic                     desc_valid,
    output logic      [        10:0] desc_length,       // link DWs with framing and LCRC
    output seq_t                     desc_seq,
    // end of TLP: index entry and sequence number
    output logic                     index_write,
    output seq_t                     index_seq,
    output logic                     index_dead,
    output logic      [POS_BITS-1:0] index_end,
    output logic                     seq_advance,
    output logic                     index_wanted,      // a last beat waits in the input register
    output logic                     index_urgent,      // ... of a TLP in progress
    output logic                     last_open,         // newest TLP still arriving
    output logic                     busy,              // a TLP is partly appended
    // a drain in this state takes the TLP's chunks back out of the ring
    output logic                     partial,           // TLP appended up to its last beat
    output logic      [POS_BITS-1:0] partial_start      // ring position of its framing DW
);

  localparam int unsigned DW_BITS = 32;
  localparam int unsigned CARRY_DWS = 5;  // framing plus a 4-DW header

  // ===========================================================================
  // INPUT REGISTER
  // ===========================================================================
  logic      held_valid;
  tlp_beat_t held;
  logic      take;
  logic      out_of_reset;

  assign tlp_ready = out_of_reset && (kill || !held_valid || take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (kill) begin
      held_valid <= 1'b0;
    end else if (tlp_ready) begin
      held_valid <= tlp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tlp_ready && tlp_valid) begin
      held <= tlp;
    end
  end

  // ===========================================================================
  // HEADER AND FRAMING
  // ===========================================================================
  logic                    header_4dw;
  logic      [       10:0] payload_dws;
  logic      [       10:0] ring_length;  // framing, header and payload
  logic      [       10:0] link_length;
  hdr_wire_t               header_wire;
  tlp_hdr_t                header_clean;
  logic      [DW_BITS-1:0] framing;

  always_comb begin
    header_clean = held.hdr;
    header_clean.td = 1'b0;
  end

  assign header_4dw = hdr_is_4dw(held.hdr.fmt_type);
  assign payload_dws = hdr_has_data(held.hdr.fmt_type) ? hdr_length_dw(held.hdr.length) : 11'd0;
  assign ring_length = payload_dws + (header_4dw ? 11'd5 : 11'd4);
  assign link_length = ring_length + 11'd1;
  assign header_wire = hdr_encode(header_clean);
  assign framing = {
    next_seq[7:0], 4'h0, next_seq[11:8], 1'b0, link_length[10:4], link_length[3:0], STP_NIBBLE
  };

  // ===========================================================================
  // CHUNK FORMATION
  // ===========================================================================
  logic                                in_tlp;
  logic                                tail_pending;  // one chunk left after the last beat
  logic                                tlp_4dw;
  logic                                tlp_bad;
  logic [           10:0]              remaining;  // ring DWs still to append
  seq_t                                tlp_seq;
  logic [   POS_BITS-1:0]              tlp_end;
  logic [  CARRY_DWS-1:0][DW_BITS-1:0] carry;
  logic [  CARRY_DWS-1:0][DW_BITS-1:0] prefix;
  logic [DW_PER_BEAT-1:0][DW_BITS-1:0] payload;
  logic                                prefix_4dw;
  logic                                start_ok;
  logic                                beat_ok;
  logic                                is_start;
  logic [           10:0]              chunk_total;
  logic [           10:0]              left_after;

  assign payload  = held.data;
  assign is_start = held_valid && held.sop && !in_tlp && !tail_pending;

  always_comb begin
    prefix = carry;
    prefix_4dw = tlp_4dw;
    if (is_start) begin
      prefix = {header_wire, framing};
      if (!header_4dw) begin
        prefix[4] = '0;
      end
      prefix_4dw = header_4dw;
    end
  end

  always_comb begin
    chunk_data = '0;
    for (int unsigned dw = 0; dw < DW_PER_BEAT; dw++) begin
      if (tail_pending) begin
        if (dw < CARRY_DWS) begin
          chunk_data[dw*DW_BITS+:DW_BITS] = carry[dw];
        end
      end else if (prefix_4dw) begin
        chunk_data[dw*DW_BITS+:DW_BITS] = (dw < 5) ? prefix[dw] : payload[dw-5];
      end else begin
        chunk_data[dw*DW_BITS+:DW_BITS] = (dw < 4) ? prefix[dw] : payload[dw-4];
      end
    end
  end

  assign chunk_total = is_start ? ring_length : remaining;
  assign chunk_count = (chunk_total >= 11'd16) ? 5'd16 : chunk_total[4:0];
  assign left_after = chunk_total - 11'(chunk_count);

  // The index write at the last beat shares the port with purge reads, so a
  // last beat waits for a free port.
  assign start_ok = start_enable && !outstanding_full && desc_room
      && (ring_free >= POS_BITS'(ring_length));
  assign beat_ok = chunk_room && !(held.eop && index_busy);
  assign take = !kill && held_valid && !tail_pending && beat_ok && (!is_start || start_ok)
      && (in_tlp || held.sop);

  // The tail chunk of a TLP whose last beat was taken is appended even in a
  // drain, because its index entry and sequence number already stand. It fits
  // without room, since the drain discards what the packer has not read.
  assign chunk_valid = tail_pending ? chunk_room || kill : take;
  assign chunk_bad = tail_pending ? tlp_bad : (tlp_bad && !is_start) || held.bad;

  assign desc_valid = take && is_start;
  assign desc_length = link_length;
  assign desc_seq = next_seq;

  assign index_write = take && held.eop;
  assign index_seq = is_start ? next_seq : tlp_seq;
  assign index_dead = chunk_bad;
  assign index_end = is_start ? write_pos + POS_BITS'(ring_length) : tlp_end;
  assign seq_advance = index_write && !index_dead;
  assign busy = in_tlp || tail_pending;
  assign partial = in_tlp;
  assign index_wanted = held_valid && held.eop && !tail_pending;
  assign index_urgent = index_wanted && in_tlp;

  // The packer starts a TLP only once its last beat is here, because from
  // then on a chunk is appended every cycle and the link never waits inside
  // the TLP.
  assign last_open = in_tlp && !(held_valid && held.eop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tlp       <= 1'b0;
      tail_pending <= 1'b0;
      tlp_bad      <= 1'b0;
      tlp_4dw      <= 1'b0;
      remaining    <= '0;
    end else if (kill) begin
      in_tlp       <= 1'b0;
      tail_pending <= 1'b0;
      tlp_bad      <= 1'b0;
    end else if (tail_pending) begin
      if (chunk_room) begin
        tail_pending <= 1'b0;
      end
    end else if (take) begin
      remaining    <= left_after;
      tlp_bad      <= chunk_bad;
      in_tlp       <= !held.eop;
      tail_pending <= held.eop && left_after != '0;
      if (is_start) begin
        tlp_4dw <= header_4dw;
      end
    end
  end

  // Tracks the write position between TLPs and holds it while one is open,
  // so take does not drive its enable.
  always_ff @(posedge clk) begin
    if (!in_tlp) begin
      partial_start <= write_pos;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      carry <= prefix_4dw ? payload[DW_PER_BEAT-1-:5] : {32'h0, payload[DW_PER_BEAT-1-:4]};
      if (is_start) begin
        tlp_seq <= next_seq;
        tlp_end <= write_pos + POS_BITS'(ring_length);
      end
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

  // a continuation beat never opens a TLP, a start never lands inside one
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || kill)
      held_valid && !tail_pending && in_tlp |-> !held.sop);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || kill)
      held_valid && !tail_pending && !in_tlp |-> held.sop);
  // a header-only TLP is one beat
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || kill)
      take && is_start && payload_dws == '0 |-> held.eop);
  // the last beat leaves at most one tail chunk of five DWs
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || kill)
      take && held.eop |-> left_after <= 11'(CARRY_DWS));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || kill)
      take && !held.eop |-> left_after != '0);
`endif

endmodule
