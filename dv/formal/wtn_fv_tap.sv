module wtn_fv_tap
  import wtn_pkg::*;
  import wtn_tb_jtag_pkg::*;
(
    input logic         gclk,
    input logic         tck,
    input logic         trst_n,
    input logic         tms,
    input logic         tdi,
    input logic         cfg_ready,
    input comp_status_t comp_status,
    input logic         net_tdo
);

  logic             tdo;
  logic             tdo_en;
  logic             tap_reset;
  logic             cfg_valid;
  comp_cfg_t        cfg_word;
  logic             net_select;
  logic             net_capture;
  logic             net_shift;
  logic             net_update;

  tap_state_e       reference;
  logic       [3:0] reference_code;
  logic       [3:0] state_code;
  logic             reference_shifting;
  logic             started;

  wtn_tap u_tap (
      .tck        (tck),
      .trst_n     (trst_n),
      .tms        (tms),
      .tdi        (tdi),
      .tdo        (tdo),
      .tdo_en     (tdo_en),
      .tap_reset  (tap_reset),
      .cfg_valid  (cfg_valid),
      .cfg_word   (cfg_word),
      .cfg_ready  (cfg_ready),
      .comp_status(comp_status),
      .net_select (net_select),
      .net_capture(net_capture),
      .net_shift  (net_shift),
      .net_update (net_update),
      .net_tdo    (net_tdo)
  );

  // reference controller
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      reference <= TLR;
    end else begin
      reference <= next_state(reference, tms);
    end
  end

  // design state code of each reference state
  always_comb begin
    unique case (reference)
      TLR: reference_code = 4'hF;
      RTI: reference_code = 4'hC;
      SEL_DR: reference_code = 4'h7;
      CAP_DR: reference_code = 4'h6;
      SHIFT_DR: reference_code = 4'h2;
      EXIT1_DR: reference_code = 4'h1;
      PAUSE_DR: reference_code = 4'h3;
      EXIT2_DR: reference_code = 4'h0;
      UPD_DR: reference_code = 4'h5;
      SEL_IR: reference_code = 4'h4;
      CAP_IR: reference_code = 4'hE;
      SHIFT_IR: reference_code = 4'hA;
      EXIT1_IR: reference_code = 4'h9;
      PAUSE_IR: reference_code = 4'hB;
      EXIT2_IR: reference_code = 4'h8;
      UPD_IR: reference_code = 4'hD;
      default: reference_code = 4'hF;
    endcase
  end

  assign state_code = u_tap.state;
  assign reference_shifting = reference == SHIFT_DR || reference == SHIFT_IR;

  // gclk flops are turned into solver-step flops by formalff in the .sby, so they see every step
  // trst_n is asserted at power-up
  always_ff @(posedge gclk) begin
    if (!trst_n) begin
      started <= 1'b1;
    end
  end

  initial started = 1'b0;

  always_comb begin
    if (!started) begin
      assume (!trst_n);
    end
  end

  // tdo_en is set at the falling edge, so it is compared while tck is low
  always_comb begin
    if (started) begin
      a_state_table : assert (state_code == reference_code);
      a_tap_reset : assert (tap_reset == (reference == TLR));
      a_tdo_en_shift : assert (tck || tdo_en == reference_shifting);
      a_net_strobes :
      assert (net_capture == (reference == CAP_DR) && net_shift == (reference == SHIFT_DR)
          && net_update == (reference == UPD_DR));
    end
    if (!trst_n) begin
      a_trst_forces_reset : assert (state_code == 4'hF && tap_reset && !tdo_en);
    end
  end

endmodule
