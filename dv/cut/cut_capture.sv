module cut_capture
  import cut_pkg::*;
(
    input  logic [      GROUPS-1:0] dom_clk,
    input  logic [      CHAINS-1:0] dom_si,
    output logic [      CHAINS-1:0] dom_so,
    input  logic                    dom_iso_en,
    input  logic                    dom_hold_en,
    input  logic                    dom_mem_bypass,
    input  logic [    TP_COUNT-1:0] dom_tp_en,
    output logic [    TP_COUNT-1:0] dom_tp_obs,
    input  logic [ FN_IN_WIDTH-1:0] fn_in,
    output logic [FN_OUT_WIDTH-1:0] fn_out,
    input  logic [WEIGHT_WIDTH-1:0] x_mem_data,
    input  logic [ PROBE_WIDTH-1:0] x_probe
);

  // capture conditions of an LBIST session
  cut_top u_top (
      .dom_clk       (dom_clk),
      .dom_rst_n     (1'b1),
      .dom_se        (1'b0),
      .dom_si        (dom_si),
      .dom_so        (dom_so),
      .dom_test_mode (1'b1),
      .dom_iso_en    (dom_iso_en),
      .dom_hold_en   (dom_hold_en),
      .dom_mem_bypass(dom_mem_bypass),
      .dom_tp_en     (dom_tp_en),
      .dom_tp_obs    (dom_tp_obs),
      .fn_in         (fn_in),
      .fn_out        (fn_out),
      .x_mem_data    (x_mem_data),
      .x_probe       (x_probe)
  );

endmodule
