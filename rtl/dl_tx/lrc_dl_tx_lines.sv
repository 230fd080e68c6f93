// Stream buffer lines and the packer window, for one bit slice of every buffer word.
module lrc_dl_tx_lines
  import lrc_pkg::*;
#(
    parameter int unsigned SLOTS = 8,  // ring lines in the stream buffer
    parameter int unsigned WIDTH = 11,  // bits of each 33-bit buffer word held here
    localparam int unsigned SLOT_BITS = $clog2(SLOTS),
    localparam int unsigned SLOT_DWS = SLOTS * DW_PER_BEAT,
    localparam int unsigned SLOT_POS_BITS = $clog2(SLOT_DWS)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                link_reset,
    input  logic                                kill,
    // fresh chunks
    input  logic                                chunk_valid,
    input  logic [DW_PER_BEAT-1:0][WIDTH-1:0]   chunk_words,
    input  logic [            4:0]              chunk_count,
    input  logic [SLOT_POS_BITS-1:0]            write_slot_pos,  // write position inside the buffer
    // lines from the ring
    input  logic                                place,
    input  logic [    SLOT_BITS-1:0]            place_slot,
    input  logic [DW_PER_BEAT-1:0][WIDTH-1:0]   place_words,
    // read position moves, as in lrc_dl_tx_buffer
    input  logic [            4:0]              consume,
    input  logic                                partial,
    input  logic [SLOT_POS_BITS-1:0]            partial_slot_pos,
    input  logic                                replay_load,
    input  logic [SLOT_POS_BITS-1:0]            replay_slot_pos,
    input  logic                                replay_done,
    // line contents and the window from the read position on
    output logic [   SLOT_DWS-1:0][WIDTH-1:0]   slot_words,
    output logic [DW_PER_BEAT-1:0][WIDTH-1:0]   window
);

  // ===========================================================================
  // CHUNK ALIGNMENT
  // ===========================================================================
  logic [DW_PER_BEAT-1:0][WIDTH-1:0] rotated;
  logic [   SLOT_DWS-1:0]            append;

  always_comb begin
    dw_index_t source;
    for (int unsigned dw = 0; dw < DW_PER_BEAT; dw++) begin
      source = DW_INDEX_BITS'(dw) - write_slot_pos[DW_INDEX_BITS-1:0];
      rotated[dw] = chunk_words[source];
    end
  end

  always_comb begin
    logic [SLOT_POS_BITS-1:0] offset;
    for (int unsigned dw = 0; dw < SLOT_DWS; dw++) begin
      offset = SLOT_POS_BITS'(dw) - write_slot_pos;
      append[dw] = chunk_valid && offset < SLOT_POS_BITS'(chunk_count);
    end
  end

  // ===========================================================================
  // LINE REGISTERS
  // ===========================================================================
  always_ff @(posedge clk) begin
    for (int unsigned dw = 0; dw < SLOT_DWS; dw++) begin
      if (append[dw]) begin
        slot_words[dw] <= rotated[dw%DW_PER_BEAT];
      end else if (place && place_slot == SLOT_BITS'(dw / DW_PER_BEAT)) begin
        slot_words[dw] <= place_words[dw%DW_PER_BEAT];
      end
    end
  end

  // ===========================================================================
  // READ POSITION
  // ===========================================================================
  // This copy of the low bits of read_pos follows the same moves as the
  // buffer's own register, so that the window leaves from registers here and
  // no input reaches an output within the cycle.
  logic [SLOT_POS_BITS-1:0] read_slot_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot_pos <= '0;
    end else if (link_reset) begin
      read_slot_pos <= '0;
    end else if (kill) begin
      if (partial) begin
        read_slot_pos <= partial_slot_pos;
      end else if (chunk_valid) begin
        read_slot_pos <= write_slot_pos + SLOT_POS_BITS'(chunk_count);
      end else begin
        read_slot_pos <= write_slot_pos;
      end
    end else if (replay_load) begin
      read_slot_pos <= replay_slot_pos;
    end else if (replay_done) begin
      read_slot_pos <= write_slot_pos;
    end else begin
      read_slot_pos <= read_slot_pos + SLOT_POS_BITS'(consume);
    end
  end

  // ===========================================================================
  // WINDOW
  // ===========================================================================
  // The window starts in the line of the read position and ends in the next
  // one, so two 8:1 line selects and one shift by the DW offset replace a
  // 128:1 select per DW. The last DW of the next line is never reached.
  typedef logic [DW_PER_BEAT-1:0][WIDTH-1:0] line_t;

  line_t     [    SLOTS-1:0] lines;
  logic      [SLOT_BITS-1:0] line;
  dw_index_t                 shift;

  assign lines  = slot_words;
  assign line   = read_slot_pos[SLOT_POS_BITS-1:DW_INDEX_BITS];
  assign shift  = read_slot_pos[DW_INDEX_BITS-1:0];

  logic [2*DW_PER_BEAT-2:0][WIDTH-1:0] pair;

  assign pair = {lines[SLOT_BITS'(line+1'b1)][DW_PER_BEAT-2:0], lines[line]};

  always_comb begin
    for (int unsigned dw = 0; dw < DW_PER_BEAT; dw++) begin
      window[dw] = pair[5'(dw)+5'(shift)];
    end
  end

endmodule
