// Window match of one AXI address against the eight outbound windows.
module lrc_axi_out_window
  import lrc_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the windows are read.
    input  settings_t                            settings,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [           63:0]       address,
    output logic                                 hit,
    output window_kind_e                         kind,
    output logic         [NUM_WINDOWS-1:0]       select,      // one-hot, lowest window wins
    output logic         [NUM_WINDOWS-1:0][51:0] offset_page  // target minus base, in 4 KB pages
);

  // WINDOW REGISTERS
  // The windows are copied into local flops, so the compares and the offset
  // subtract start at a register here and not at the far end of the settings
  // nets. The offset is one cycle behind the compare, as the translation is
  // one stage behind the match, so both see the same settings.
  logic         [NUM_WINDOWS-1:0]       enable;
  window_kind_e [NUM_WINDOWS-1:0]       window_kind;
  logic         [NUM_WINDOWS-1:0][63:0] base;
  logic         [NUM_WINDOWS-1:0][63:0] limit;
  logic         [NUM_WINDOWS-1:0][51:0] target_page;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable      <= '0;
      window_kind <= {NUM_WINDOWS{WIN_MEM}};
      base        <= '0;
      limit       <= '0;
      target_page <= '0;
      offset_page <= '0;
    end else begin
      for (int i = 0; i < NUM_WINDOWS; i++) begin
        enable[i]      <= settings.window[i].enable;
        window_kind[i] <= settings.window[i].kind;
        base[i]        <= settings.window[i].base;
        limit[i]       <= settings.window[i].limit;
        target_page[i] <= settings.window[i].target[63:12];
        offset_page[i] <= target_page[i] - base[i][63:12];
      end
    end
  end

  // MATCH
  logic [NUM_WINDOWS-1:0] in_window;

  always_comb begin
    for (int i = 0; i < NUM_WINDOWS; i++) begin
      in_window[i] = enable[i] && address >= base[i] && address <= limit[i];
    end
  end

  always_comb begin
    hit    = 1'b0;
    kind   = WIN_MEM;
    select = '0;
    for (int i = NUM_WINDOWS - 1; i >= 0; i--) begin
      if (in_window[i]) begin
        hit    = 1'b1;
        kind   = window_kind[i];
        select = NUM_WINDOWS'(1) << i;
      end
    end
  end

endmodule
