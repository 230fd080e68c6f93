// CRC-32 lane over the DWs of one packet in a 512-bit beat, as LCRC or ECRC.
module lrc_crc32_lane
  import lrc_pkg::*;
#(
    parameter bit ECRC = 1'b0  // 0: LCRC seeded with the sequence number, 1: ECRC with variant bits
) (
    input  logic         clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions also sample the reset synchronously
    input  logic         rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic         in_valid,
    input  beat_t        in_data,
    input  logic  [15:0] in_dw_mask,  // DWs of this packet in this beat, contiguous
    input  logic         in_first,    // first beat of the packet
    input  logic         in_last,     // last beat of the packet
    input  seq_t         in_seq,      // LCRC only, with in_first
    input  logic         in_abandon,  // drop the open packet after the beat of this cycle
    output logic         out_valid,   // CRC_LATENCY cycles after the last beat
    output logic  [31:0] out_crc      // as transmitted, byte 0 at [7:0]
);

  // ===========================================================================
  // CRC ALGEBRA
  // ===========================================================================
  // The register is kept bit-reversed (04C11DB7h reflected), so bit 0 of each
  // DW is taken first and the complemented register is the LCRC as sent.
  // Taking one DW d from state s gives Z(s ^ d), where Z shifts 32 zero bits.
  // A beat is folded as if it always ended at DW 15, and the final state is
  // shifted back over the unused tail DWs.
  localparam int unsigned CRC_BITS = 32;
  localparam int unsigned DW_BITS = 32;
  localparam int unsigned DWS = DW_PER_BEAT;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned DWS_PER_GROUP = DWS / GROUPS;
  localparam logic [CRC_BITS-1:0] POLY_REFLECTED = 32'hEDB88320;
  localparam logic [CRC_BITS-1:0] SEED = 32'hFFFFFFFF;
  localparam int unsigned PREFIX_BITS = 16;
  localparam int unsigned TYPE0_BIT = 0;  // Type[0], byte 0 bit 0 of header DW0
  localparam int unsigned EP_BIT = 22;  // EP, byte 2 bit 6 of header DW0

  typedef logic [CRC_BITS-1:0][CRC_BITS-1:0] matrix_t;  // [output bit] = input mask
  typedef matrix_t [DWS-1:0] matrix_set_t;

  function automatic logic [CRC_BITS-1:0] shift_forward(input logic [CRC_BITS-1:0] value,
                                                        input int unsigned bits);
    for (int unsigned step = 0; step < bits; step++) begin
      value = value[0] ? (value >> 1) ^ POLY_REFLECTED : value >> 1;
    end
    return value;
  endfunction

  // Bit 31 after a forward step equals the bit that fed back, so the step is
  // undone from the top.
  function automatic logic [CRC_BITS-1:0] shift_back(input logic [CRC_BITS-1:0] value,
                                                     input int unsigned bits);
    logic feedback;
    for (int unsigned step = 0; step < bits; step++) begin
      feedback = value[CRC_BITS-1];
      value = feedback ? value ^ POLY_REFLECTED : value;
      value = {value[CRC_BITS-2:0], feedback};
    end
    return value;
  endfunction

  function automatic matrix_t transpose(input matrix_t columns);
    matrix_t rows;
    for (int unsigned row = 0; row < CRC_BITS; row++) begin
      for (int unsigned column = 0; column < CRC_BITS; column++) begin
        rows[row][column] = columns[column][row];
      end
    end
    return rows;
  endfunction

  function automatic matrix_t forward_matrix(input int unsigned bits);
    matrix_t columns;
    for (int unsigned column = 0; column < CRC_BITS; column++) begin
      columns[column] = shift_forward(CRC_BITS'(1) << column, bits);
    end
    return transpose(columns);
  endfunction

  function automatic matrix_t back_matrix(input int unsigned bits);
    matrix_t columns;
    for (int unsigned column = 0; column < CRC_BITS; column++) begin
      columns[column] = shift_back(CRC_BITS'(1) << column, bits);
    end
    return transpose(columns);
  endfunction

  // DW j of a beat is shifted over itself and the DWs after it. Built one DW
  // at a time to keep elaboration short.
  function automatic matrix_set_t position_matrices();
    matrix_set_t set;
    matrix_t     columns;
    for (int unsigned column = 0; column < CRC_BITS; column++) begin
      columns[column] = shift_forward(CRC_BITS'(1) << column, DW_BITS);
    end
    for (int position = DWS - 1; position >= 0; position--) begin
      set[position] = transpose(columns);
      for (int unsigned column = 0; column < CRC_BITS; column++) begin
        columns[column] = shift_forward(columns[column], DW_BITS);
      end
    end
    return set;
  endfunction

  function automatic matrix_set_t tail_matrices();
    matrix_set_t set;
    for (int unsigned tail = 0; tail < DWS; tail++) begin
      set[tail] = back_matrix(tail * DW_BITS);
    end
    return set;
  endfunction

  function automatic logic [CRC_BITS-1:0] apply(input matrix_t matrix,
                                                input logic [CRC_BITS-1:0] value);
    logic [CRC_BITS-1:0] result;
    for (int unsigned row = 0; row < CRC_BITS; row++) begin
      result[row] = ^(matrix[row] & value);
    end
    return result;
  endfunction

  localparam matrix_set_t POSITION_MATRIX = position_matrices();
  localparam matrix_t BEAT_MATRIX = forward_matrix(DWS * DW_BITS);
  localparam matrix_set_t TAIL_MATRIX = tail_matrices();
  localparam matrix_t PREFIX_MATRIX = forward_matrix(PREFIX_BITS);

  // ===========================================================================
  // STAGE 1: PARTIAL CRC PER DW POSITION
  // ===========================================================================
  logic [     CRC_BITS-1:0]               init_state;
  logic [          DWS-1:0]               start_dw;
  logic [          DWS-1:0]               end_dw;
  logic [          DWS-1:0][ DW_BITS-1:0] folded_dw;
  logic [          DWS-1:0][CRC_BITS-1:0] position_crc;
  logic [       GROUPS-1:0][CRC_BITS-1:0] group_crc;
  logic [DW_INDEX_BITS-1:0]               last_dw;
  logic                                   mask_empty;

  // the seed taken through the reserved nibble and sequence number
  if (ECRC) begin : g_ecrc_init
    // verilator lint_off UNUSEDSIGNAL
    // ECRC has no sequence number prefix
    logic unused_seq;
    // verilator lint_on UNUSEDSIGNAL
    assign unused_seq = ^in_seq;
    assign init_state = SEED;
  end else begin : g_lcrc_init
    assign init_state = apply(PREFIX_MATRIX, SEED ^ {16'h0000, in_seq[7:0], 4'h0, in_seq[11:8]});
  end

  assign start_dw = in_dw_mask & ~{in_dw_mask[DWS-2:0], 1'b0};

  // A first beat may carry no packet DW (framing token in DW 15), so the
  // header DW can arrive in the next beat.
  logic awaiting_head;
  logic head_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaiting_head <= 1'b0;
    end else if (in_abandon) begin
      awaiting_head <= 1'b0;
    end else if (in_valid) begin
      awaiting_head <= head_beat && mask_empty && !in_last;
    end
  end

  assign head_beat = in_first || awaiting_head;

  // The first DW of the packet takes the seed state, which is the same as
  // starting from it. In a later beat the seed is already in the state.
  always_comb begin
    for (int unsigned position = 0; position < DWS; position++) begin
      folded_dw[position] = in_dw_mask[position] ? in_data[position*DW_BITS+:DW_BITS] : '0;
      if (ECRC && head_beat && start_dw[position]) begin
        folded_dw[position][TYPE0_BIT] = 1'b1;
        folded_dw[position][EP_BIT] = 1'b1;
      end
      if (in_first && start_dw[position]) begin
        folded_dw[position] = folded_dw[position] ^ init_state;
      end
    end
  end

  for (genvar position = 0; position < DWS; position++) begin : g_position
    assign position_crc[position] = apply(POSITION_MATRIX[position], folded_dw[position]);
  end

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      group_crc[group] = '0;
      for (int unsigned member = 0; member < DWS_PER_GROUP; member++) begin
        group_crc[group] = group_crc[group] ^ position_crc[group*DWS_PER_GROUP+member];
      end
    end
  end

  // the mask is contiguous, so its last DW is one-hot and encodes by ORs
  assign end_dw = in_dw_mask & ~{1'b0, in_dw_mask[DWS-1:1]};

  always_comb begin
    last_dw = '0;
    for (int unsigned position = 0; position < DWS; position++) begin
      last_dw = last_dw | (end_dw[position] ? DW_INDEX_BITS'(position) : '0);
    end
  end

  assign mask_empty = in_dw_mask == '0;

  logic                                   stage1_valid;
  logic                                   stage1_first;
  logic                                   stage1_last;
  logic                                   stage1_empty;
  logic [DW_INDEX_BITS-1:0]               stage1_tail;  // unused DWs after the packet
  logic [       GROUPS-1:0][CRC_BITS-1:0] stage1_group;
  logic [     CRC_BITS-1:0]               stage1_init;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage1_first <= 1'b0;
      stage1_last  <= 1'b0;
      stage1_empty <= 1'b0;
    end else begin
      stage1_valid <= in_valid;
      stage1_first <= in_valid && in_first;
      stage1_last  <= in_valid && in_last;
      stage1_empty <= mask_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage1_group <= group_crc;
      stage1_tail  <= DW_INDEX_BITS'(DWS - 1) - last_dw;
      stage1_init  <= init_state;
    end
  end

  // ===========================================================================
  // STAGE 2: COMBINE, CARRY THE STATE, FINISH
  // ===========================================================================
  logic [CRC_BITS-1:0] beat_crc;
  logic [CRC_BITS-1:0] carried;
  logic [CRC_BITS-1:0] state;
  logic [CRC_BITS-1:0] state_next;
  logic [CRC_BITS-1:0] finished;
  logic [CRC_BITS-1:0] finished_hold;  // result as of the last beat with packet DWs
  logic [DWS-1:0][CRC_BITS-1:0] state_shifted;
  logic [DWS-1:0][CRC_BITS-1:0] beat_shifted;

  always_comb begin
    beat_crc = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      beat_crc = beat_crc ^ stage1_group[group];
    end
  end

  assign carried = stage1_first ? '0 : apply(BEAT_MATRIX, state);

  // A beat without packet DWs leaves the state as it was
  always_comb begin
    if (stage1_empty) begin
      state_next = stage1_first ? stage1_init : state;
    end else begin
      state_next = carried ^ beat_crc;
    end
  end

  // The state is kept as if every beat ran to DW 15. The result is shifted
  // back over the unused tail, which splits into a shift of the old state and
  // one of this beat, so the two run side by side. An empty beat repeats the
  // result of the beat before it.
  for (genvar tail = 0; tail < DWS; tail++) begin : g_tail
    assign state_shifted[tail] = apply(POSITION_MATRIX[tail], state);
    assign beat_shifted[tail]  = apply(TAIL_MATRIX[tail], beat_crc);
  end

  always_comb begin
    if (stage1_empty) begin
      finished = stage1_first ? stage1_init : finished_hold;
    end else if (stage1_first) begin
      finished = beat_shifted[stage1_tail];
    end else begin
      finished = state_shifted[stage1_tail] ^ beat_shifted[stage1_tail];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= stage1_valid && stage1_last;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_valid) begin
      state         <= state_next;
      finished_hold <= finished;
    end
    if (stage1_valid && stage1_last) begin
      out_crc <= ~finished;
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

  logic in_packet;  // a first beat was seen and its last beat not yet
  logic tail_closed;  // an earlier beat of the packet ended before DW 15

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet   <= 1'b0;
      tail_closed <= 1'b0;
    end else if (in_abandon) begin
      in_packet   <= 1'b0;
      tail_closed <= 1'b0;
    end else if (in_valid) begin
      in_packet <= !in_last;
      tail_closed <= !in_last && ((tail_closed && !in_first) ||
                                  (!mask_empty && !in_dw_mask[DWS-1]));
    end
  end

  // DWs of one beat are contiguous
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_valid |-> $countones(
      start_dw
  ) <= 1);
  // a packet is framed by first and last beats
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      in_valid && !in_first |-> in_packet);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      in_valid && in_first |-> !in_packet);
  // after the first beat, DWs continue from DW 0 and stop only at the end
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      in_valid && !in_first && !mask_empty |-> in_dw_mask[0] && !tail_closed);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid |-> !$isunknown(
      out_crc
  ));
`endif

endmodule
