module wtn_diag
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,

    wtn_diag_if.diag diag_if,
    wtn_misr_if.diag misr_if
);

  // placeholder until diagnosis is built
  assign diag_if.request = 1'b0;
  assign diag_if.slice = '0;
  assign diag_if.pending = 1'b0;
  assign diag_if.result = '0;
  assign diag_if.ev_diag = 1'b0;
  assign diag_if.read_data = '0;

  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{clk, rst, diag_if.slice_fail, diag_if.fail_slice, diag_if.released,
      diag_if.clear, diag_if.session_start, diag_if.session_end, diag_if.session_complete,
      diag_if.session_invalid, diag_if.read, diag_if.read_row, diag_if.read_word,
      misr_if.unload, misr_if.pattern_last, misr_if.interval_last, misr_if.slice_last,
      misr_if.interval_unload, misr_if.capture_valid, misr_if.capture_data,
      misr_if.interval_done, misr_if.interval_fail};
  // verilator lint_on UNUSEDSIGNAL

endmodule
