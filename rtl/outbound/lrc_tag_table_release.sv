// Second release stage of the tag table: arrived DWs, status and retries read, updated and written back.
module lrc_tag_table_release
  import lrc_pkg::*;
  import lrc_outbound_pkg::*;
#(
    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG,
    localparam int unsigned TAG_INDEX_BITS = $clog2(CFG.num_tags)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              flush,
    // verilator lint_off UNUSEDSIGNAL
    // Only the retry count is read.
    input  settings_t                         settings,
    // verilator lint_on UNUSEDSIGNAL
    // fields written at the take
    input  logic                              take,
    input  logic         [TAG_INDEX_BITS-1:0] take_tag,
    // verilator lint_off UNUSEDSIGNAL
    // Only the lower address and the length are kept here.
    input  tag_fields_t                       take_fields,
    // verilator lint_on UNUSEDSIGNAL
    // release as decided in its own cycle
    input  logic                              rel_take,
    input  logic                              rel_accept,
    input  logic                              rel_unfit,
    input  logic         [TAG_INDEX_BITS-1:0] rel_tag,
    input  logic                              rel_first,        // no piece of the tag released yet
    input  logic                              rel_data,
    input  logic         [               5:0] rel_length,
    input  logic         [               2:0] rel_status,
    input  logic                              rel_bad,          // not SC, or EP
    input  logic                              rel_completes,
    input  logic                              rel_crs_retry,
    input  logic                              rel_retried,      // the tag was re-issued before
    input  logic                              rel_discard,
    input  logic                              rel_life,
    input  tlp_hdr_t                          rel_hdr,
    // cancel of an expired tag
    input  logic                              cancel,
    input  logic         [TAG_INDEX_BITS-1:0] cancel_tag,
    // arrival record, one cycle after the release
    output logic                              record_push,
    output logic         [TAG_INDEX_BITS-1:0] record_tag,
    output logic                              record_life,
    output logic         [               5:0] record_length,
    output logic                              record_dropped,
    // ring accounting
    output logic         [ RING_PTR_BITS-1:0] returned_dw,
    // CRS retries
    output logic                              retry_update,
    output logic         [TAG_INDEX_BITS-1:0] retry_tag,
    output logic                              retry_left,
    // status for the read engine
    input  logic         [TAG_INDEX_BITS-1:0] r_query_tag,
    input  logic                              r_query_released,
    output logic         [               2:0] r_status,
    output err_report_t                       err
);

  localparam int unsigned NUM_TAGS = CFG.num_tags;
  localparam int unsigned NP_TAGS = CFG.np_write_tags;
  localparam int unsigned NP_BASE = NUM_TAGS - NP_TAGS;
  localparam int unsigned NP_INDEX_BITS = (NP_TAGS > 1) ? $clog2(NP_TAGS) : 1;

  typedef logic [TAG_INDEX_BITS-1:0] tag_t;
  typedef logic [NP_INDEX_BITS-1:0] np_index_t;

  typedef struct packed {
    logic [5:0] arrived;
    logic [2:0] status;
  } progress_t;


  typedef struct packed {
    logic       take;
    logic       accept;
    logic       unfit;
    tag_t       tag;
    logic       first;
    logic       data;
    logic [5:0] length;
    logic [2:0] status;
    logic       bad;
    logic       completes;
    logic       crs_retry;
    logic       retried;
    logic       discard;
    logic       life;
  } staged_t;

  // Non-posted tags are the last NP_TAGS, so their low bits number them.
  function automatic np_index_t np_index(input tag_t tag);
    return np_index_t'(tag - tag_t'(NP_BASE));
  endfunction

  // ===========================================================================
  // STAGE REGISTER
  // ===========================================================================
  staged_t  staged;
  tlp_hdr_t staged_hdr;
  logic     cancel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged   <= '0;
      cancel_q <= 1'b0;
    end else if (flush) begin
      staged   <= '0;
      cancel_q <= 1'b0;
    end else begin
      staged <= '{
          take: rel_take,
          accept: rel_accept,
          unfit: rel_unfit,
          tag: rel_tag,
          first: rel_first,
          data: rel_data,
          length: rel_length,
          status: rel_status,
          bad: rel_bad,
          completes: rel_completes,
          crs_retry: rel_crs_retry,
          retried: rel_retried,
          discard: rel_discard,
          life: rel_life
      };
      cancel_q <= cancel;
    end
  end

  always_ff @(posedge clk) begin
    staged_hdr <= rel_hdr;
  end

  // ===========================================================================
  // REGISTER FILES
  // ===========================================================================
  // Every copy is read in the release or cancel cycle and answers in this
  // stage. A row written here in the cycle it is read again comes through
  // the progress bypass.
  logic [5:0]  release_length;
  logic [5:0]  cancel_length;
  progress_t   progress_read;
  progress_t   progress_new;
  logic        progress_write;
  logic [7:0]  retries_read;
  logic [7:0]  retries_new;
  logic [2:0]  status_read;

  lrc_regfile #(
      .WIDTH(6),
      .DEPTH(NUM_TAGS)
  ) u_release_length (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (take),
      .write_addr(take_tag),
      .write_data(take_fields.length),
      .read      (rel_take),
      .read_addr (rel_tag),
      .read_data (release_length)
  );

  lrc_regfile #(
      .WIDTH(6),
      .DEPTH(NUM_TAGS)
  ) u_cancel_length (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (take),
      .write_addr(take_tag),
      .write_data(take_fields.length),
      .read      (cancel),
      .read_addr (cancel_tag),
      .read_data (cancel_length)
  );

  lrc_regfile #(
      .WIDTH($bits(progress_t)),
      .DEPTH(NUM_TAGS)
  ) u_progress (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (progress_write),
      .write_addr(staged.tag),
      .write_data(progress_new),
      .read      (rel_take),
      .read_addr (rel_tag),
      .read_data (progress_read)
  );

  lrc_regfile #(
      .WIDTH(3),
      .DEPTH(NUM_TAGS)
  ) u_status (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (progress_write),
      .write_addr(staged.tag),
      .write_data(progress_new.status),
      .read      (1'b1),
      .read_addr (r_query_tag),
      .read_data (status_read)
  );

  lrc_regfile #(
      .WIDTH(8),
      .DEPTH(NP_TAGS)
  ) u_retries (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (retry_update),
      .write_addr(np_index(staged.tag)),
      .write_data(retries_new),
      .read      (rel_take),
      .read_addr (np_index(rel_tag)),
      .read_data (retries_read)
  );

  // ===========================================================================
  // UPDATE
  // ===========================================================================
  logic      bypass_valid;
  progress_t bypass;
  progress_t progress_old;
  logic [5:0] added;
  logic [6:0] reach;

  always_comb begin
    if (staged.first) begin
      progress_old = '{arrived: '0, status: CPL_SC};
    end else if (bypass_valid) begin
      progress_old = bypass;
    end else begin
      progress_old = progress_read;
    end
    added = staged.data ? staged.length : 6'd0;
    reach = 7'(progress_old.arrived) + 7'(added);
    progress_new.arrived = progress_old.arrived + added;
    progress_new.status = staged.bad ? staged.status : progress_old.status;
  end

  assign progress_write = staged.accept && !staged.crs_retry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_valid <= 1'b0;
      bypass       <= '0;
    end else begin
      bypass_valid <= progress_write && rel_take && rel_tag == staged.tag && !flush;
      bypass       <= progress_new;
    end
  end

  // DWs reserved but never to arrive return when the tag completes, or at
  // the cancel of a tag that was never sent.
  always_comb begin
    returned_dw = '0;
    if (staged.accept && staged.completes && 7'(release_length) > reach) begin
      returned_dw = RING_PTR_BITS'(7'(release_length) - reach);
    end
    if (cancel_q) begin
      returned_dw = returned_dw + RING_PTR_BITS'(cancel_length);
    end
  end

  assign record_push    = staged.take && staged.data && !staged.crs_retry;
  assign record_tag     = staged.tag;
  assign record_life    = staged.life;
  assign record_length  = staged.length;
  assign record_dropped = staged.discard || staged.unfit;

  // CRS retries of the non-posted tags
  assign retry_update = staged.accept && staged.crs_retry;
  assign retry_tag    = staged.tag;
  assign retries_new  = (staged.retried ? retries_read : 8'd0) + 8'd1;
  assign retry_left   = retries_new < settings.crs_retry_count;

  // ===========================================================================
  // READ ENGINE STATUS
  // ===========================================================================
  // The answer is registered like the other tag state, and a release of the
  // queried tag in the query cycle is merged in this stage.
  logic       query_take;
  logic       query_release;
  logic       query_write;
  logic       query_released;
  logic [2:0] query_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_take     <= 1'b0;
      query_release  <= 1'b0;
      query_write    <= 1'b0;
      query_released <= 1'b0;
      query_status   <= CPL_SC;
    end else begin
      query_take     <= take && take_tag == r_query_tag && !flush;
      query_release  <= rel_accept && !rel_crs_retry && rel_tag == r_query_tag && !flush;
      query_write    <= progress_write && staged.tag == r_query_tag && !flush;
      query_released <= r_query_released && !flush;
      query_status   <= progress_new.status;
    end
  end

  always_comb begin
    if (query_take) begin
      r_status = CPL_SC;
    end else if (query_release) begin
      r_status = progress_new.status;
    end else if (!query_released) begin
      r_status = CPL_SC;
    end else if (query_write) begin
      r_status = query_status;
    end else begin
      r_status = status_read;
    end
  end

  // ===========================================================================
  // ERRORS
  // ===========================================================================
  // A completion that loses against its timeout is dropped and logged like a
  // copy that does not fit.
  logic report;

  assign report = staged.unfit || (staged.accept && staged.discard);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err <= '0;
    end else begin
      err                         <= '0;
      err.set[ERR_UNEXPECTED_CPL] <= report;
      err.log_valid               <= report;
      err.log_kind                <= ERR_UNEXPECTED_CPL;
      err.log_hdr                 <= hdr_encode(staged_hdr);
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

  // Decided from flags in the release cycle, the end of a tag agrees with
  // its lengths.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      staged.accept && !staged.crs_retry && staged.data |->
      staged.completes == (reach >= 7'(release_length)));

  // a re-issued tag is not released again before it is sent again
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      retry_update |-> !(rel_accept && rel_tag == staged.tag));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      retry_update |-> staged.tag >= tag_t'(NP_BASE));
`endif

endmodule
