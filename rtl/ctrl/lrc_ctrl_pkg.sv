// Types passed among the configuration space, register block and error unit.
package lrc_ctrl_pkg;

  // Device Control and Root Control bits that steer error reporting
  typedef struct packed {
    logic cor_report;
    logic nonfatal_report;
    logic fatal_report;
    logic ur_report;
    logic command_serr;  // Command SERR# Enable
    logic serr_cor;
    logic serr_nonfatal;
    logic serr_fatal;
  } err_control_t;

  // Device Status set pulses
  typedef struct packed {
    logic cor;
    logic nonfatal;
    logic fatal;
    logic unsupported;
  } err_detected_t;

  // CONFIGURATION SPACE DW INDICES
  localparam logic [9:0] VSEC_FIRST_DW = 10'h040;  // 0x100
  localparam logic [9:0] VSEC_CONTAIN_STATUS_DW = 10'h04D;  // 0x134

endpackage
