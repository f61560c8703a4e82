module cut_top
  import cut_pkg::*;
(
    input  logic [      GROUPS-1:0] dom_clk,
    input  logic                    dom_rst_n,
    input  logic                    dom_se,
    input  logic [      CHAINS-1:0] dom_si,
    output logic [      CHAINS-1:0] dom_so,
    input  logic                    dom_test_mode,
    input  logic                    dom_iso_en,
    input  logic                    dom_hold_en,
    input  logic                    dom_mem_bypass,
    input  logic [    TP_COUNT-1:0] dom_tp_en,
    output logic [    TP_COUNT-1:0] dom_tp_obs,
    input  logic [ FN_IN_WIDTH-1:0] fn_in,
    output logic [FN_OUT_WIDTH-1:0] fn_out,
    input  logic [WEIGHT_WIDTH-1:0] x_mem_data,
    input  logic [ PROBE_WIDTH-1:0] x_probe
`ifdef WTN_TB_MEM
    ,
    input  logic                    coef_mb_sel,
    input  logic [            11:0] mb_addr,
    input  logic [            31:0] mb_wdata,
    input  logic                    mb_we,
    input  logic                    mb_re,
    output logic [            31:0] coef_mb_rdata
`endif
);

  localparam int unsigned GAP_BITS = ROW_GAP * STAGE_BITS;
  localparam int unsigned GAP2_GROUP1_BITS = GAP2_STAGES_GROUP1 * STAGE_BITS;
  localparam int unsigned GAP2_GROUP2_BITS = GAP2_STAGES_GROUP2 * STAGE_BITS;
  localparam int unsigned GAP2_GROUP0_BITS = GAP2_STAGES_GROUP0 * STAGE_BITS;
  localparam int unsigned GAP3_GROUP2_BITS = GAP3_STAGES_GROUP2 * STAGE_BITS;
  localparam int unsigned GAP3_GROUP3_BITS = GAP3_STAGES_GROUP3 * STAGE_BITS;

  // scan cells by group
  logic [GROUPS-1:0][GROUP_CELLS-1:0] group_q;
  logic [GROUPS-1:0][GROUP_CELLS-1:0] group_d;

  logic [INPUT_BITS-1:0] input_q;
  logic [INPUT_BITS-1:0] input_d;
  logic [OUTPUT_BITS-1:0] output_q;
  logic [OUTPUT_BITS-1:0] output_d;
  logic [CELLS-1:0][CELL_BITS-1:0] cell_q;
  logic [CELLS-1:0][CELL_BITS-1:0] cell_d;
  logic [GAP_BITS-1:0] gap1_q;
  logic [GAP_BITS-1:0] gap1_d;
  logic [GAP2_GROUP1_BITS-1:0] gap2_group1_q;
  logic [GAP2_GROUP1_BITS-1:0] gap2_group1_d;
  logic [GAP2_GROUP2_BITS-1:0] gap2_group2_q;
  logic [GAP2_GROUP2_BITS-1:0] gap2_group2_d;
  logic [GAP2_GROUP0_BITS-1:0] gap2_group0_q;
  logic [GAP2_GROUP0_BITS-1:0] gap2_group0_d;
  logic [GAP3_GROUP2_BITS-1:0] gap3_group2_q;
  logic [GAP3_GROUP2_BITS-1:0] gap3_group2_d;
  logic [GAP3_GROUP3_BITS-1:0] gap3_group3_q;
  logic [GAP3_GROUP3_BITS-1:0] gap3_group3_d;
  logic [GAP_BITS-1:0] gap4_q;
  logic [GAP_BITS-1:0] gap4_d;
  logic [PROBE_CELLS_GROUP0-1:0] probe0_q;
  logic [PROBE_CELLS_GROUP0-1:0] probe0_d;
  logic [PROBE_CELLS_GROUP2-1:0] probe2_q;
  logic [PROBE_CELLS_GROUP2-1:0] probe2_d;
  logic [PROBE_CELLS_GROUP3-1:0] probe3_q;
  logic [PROBE_CELLS_GROUP3-1:0] probe3_d;

  // datapath streams
  pixel_t [CELLS-1:0] cell_x_in;
  pixel_t [CELLS-1:0] cell_x_out;
  sum_t [CELLS-1:0] cell_y_out;
  weight_t [CELLS-1:0] cell_weight_out;
  pixel_t input_x;
  weight_t input_weight;
  pixel_t gap1_x;
  pixel_t gap2_group1_x;
  pixel_t gap2_group2_x;
  pixel_t gap2_x;
  pixel_t gap3_group2_x;
  pixel_t gap3_x;
  pixel_t gap4_x;

  // observation points of every unit
  logic [UNITS-1:0][TP_COUNT-1:0] unit_obs;

  // coefficient memory
  logic coef_write;
  logic [COEF_ADDR_WIDTH-1:0] coef_write_addr;
  logic [WEIGHT_WIDTH-1:0] coef_write_data;
  logic [COEF_ADDR_WIDTH-1:0] coef_read_addr;
  logic [WEIGHT_WIDTH-1:0] coef_read_data;

  // chain stitching, lowest bits nearest the chain heads of group chain 0
  assign group_q[0] = {probe0_q, gap2_group0_q, gap1_q, cell_q[GROUP1_FIRST_CELL-1:0], input_q};
  assign group_q[1] = {gap2_group1_q, cell_q[GROUP2_FIRST_CELL-1:GROUP1_FIRST_CELL]};
  assign group_q[2] = {
    probe2_q, gap2_group2_q, gap3_group2_q, cell_q[GROUP3_FIRST_CELL-1:GROUP2_FIRST_CELL]
  };
  assign group_q[3] = {
    probe3_q, output_q, gap3_group3_q, gap4_q, cell_q[CELLS-1:GROUP3_FIRST_CELL]
  };

  assign {probe0_d, gap2_group0_d, gap1_d, cell_d[GROUP1_FIRST_CELL-1:0], input_d} = group_d[0];
  assign {gap2_group1_d, cell_d[GROUP2_FIRST_CELL-1:GROUP1_FIRST_CELL]} = group_d[1];
  assign {probe2_d, gap2_group2_d, gap3_group2_d, cell_d[GROUP3_FIRST_CELL-1:GROUP2_FIRST_CELL]} = group_d[2];
  assign {probe3_d, output_d, gap3_group3_d, gap4_d, cell_d[CELLS-1:GROUP3_FIRST_CELL]} = group_d[3];

  for (genvar group = 0; group < GROUPS; group++) begin : g_scan
    cut_scan_group u_scan (
        .scan_in (dom_si[group*GROUP_CHAINS+:GROUP_CHAINS]),
        .scan_out(dom_so[group*GROUP_CHAINS+:GROUP_CHAINS]),
        .cells_q (group_q[group]),
        .cells_d (group_d[group])
    );
  end

  // input stage and coefficient memory
  cut_input u_input (
      .clk            (dom_clk[0]),
      .rst_n          (dom_rst_n),
      .scan_en        (dom_se),
      .scan_d         (input_d),
      .scan_q         (input_q),
      .iso_en         (dom_iso_en),
      .fn_in          (fn_in),
      .coef_write     (coef_write),
      .coef_write_addr(coef_write_addr),
      .coef_write_data(coef_write_data),
      .coef_read_addr (coef_read_addr),
      .coef_read_data (coef_read_data),
      .x_out          (input_x),
      .weight_out     (input_weight),
      .tp_en          (dom_tp_en),
      .tp_obs         (unit_obs[UNIT_INPUT])
  );

  cut_ram u_coef_ram (
      .clk         (dom_clk[0]),
      .test_mode   (dom_test_mode),
      .bypass      (dom_mem_bypass),
      .write       (coef_write),
      .write_addr  (coef_write_addr),
      .write_data  (coef_write_data),
      .read_addr   (coef_read_addr),
      .read_data   (coef_read_data),
      .unknown_data(x_mem_data)
`ifdef WTN_TB_MEM
      ,
      .scan_en     (dom_se),
      .mb_sel      (coef_mb_sel),
      .mb_addr     (mb_addr),
      .mb_wdata    (mb_wdata),
      .mb_we       (mb_we),
      .mb_re       (mb_re),
      .mb_rdata    (coef_mb_rdata)
`endif
  );

  // systolic cells
  for (genvar index = 0; index < CELLS; index++) begin : g_cell
    if (index == 0) begin : g_first
      assign cell_x_in[index] = input_x;
    end else if (index == 5) begin : g_after_gap1
      assign cell_x_in[index] = gap1_x;
    end else if (index == 10) begin : g_after_gap2
      assign cell_x_in[index] = gap2_x;
    end else if (index == 15) begin : g_after_gap3
      assign cell_x_in[index] = gap3_x;
    end else if (index == 20) begin : g_after_gap4
      assign cell_x_in[index] = gap4_x;
    end else begin : g_chained
      assign cell_x_in[index] = cell_x_out[index-1];
    end

    cut_cell #(
        .UNIT(index)
    ) u_cell (
        .clk       (dom_clk[cell_group(index)]),
        .rst_n     (dom_rst_n),
        .scan_en   (dom_se),
        .scan_d    (cell_d[index]),
        .scan_q    (cell_q[index]),
        .x_in      (cell_x_in[index]),
        .x_out     (cell_x_out[index]),
        .y_in      (index == 0 ? '0 : cell_y_out[index==0?0 : index-1]),
        .y_out     (cell_y_out[index]),
        .weight_in (index == 0 ? input_weight : cell_weight_out[index==0?0 : index-1]),
        .weight_out(cell_weight_out[index]),
        .tp_en     (dom_tp_en),
        .tp_obs    (unit_obs[index])
    );
  end

  // row-gap lines
  cut_delay #(
      .UNIT  (UNIT_GAP1),
      .STAGES(ROW_GAP)
  ) u_gap1 (
      .clk    (dom_clk[0]),
      .rst_n  (dom_rst_n),
      .scan_en(dom_se),
      .scan_d (gap1_d),
      .scan_q (gap1_q),
      .x_in   (cell_x_out[4]),
      .x_out  (gap1_x),
      .tp_en  (dom_tp_en),
      .tp_obs (unit_obs[UNIT_GAP1])
  );

  cut_delay #(
      .UNIT  (UNIT_GAP2_GROUP1),
      .STAGES(GAP2_STAGES_GROUP1)
  ) u_gap2_group1 (
      .clk    (dom_clk[1]),
      .rst_n  (dom_rst_n),
      .scan_en(dom_se),
      .scan_d (gap2_group1_d),
      .scan_q (gap2_group1_q),
      .x_in   (cell_x_out[9]),
      .x_out  (gap2_group1_x),
      .tp_en  (dom_tp_en),
      .tp_obs (unit_obs[UNIT_GAP2_GROUP1])
  );

  cut_delay #(
      .UNIT  (UNIT_GAP2_GROUP2),
      .STAGES(GAP2_STAGES_GROUP2)
  ) u_gap2_group2 (
      .clk    (dom_clk[2]),
      .rst_n  (dom_rst_n),
      .scan_en(dom_se),
      .scan_d (gap2_group2_d),
      .scan_q (gap2_group2_q),
      .x_in   (gap2_group1_x),
      .x_out  (gap2_group2_x),
      .tp_en  (dom_tp_en),
      .tp_obs (unit_obs[UNIT_GAP2_GROUP2])
  );

  cut_delay #(
      .UNIT  (UNIT_GAP2_GROUP0),
      .STAGES(GAP2_STAGES_GROUP0)
  ) u_gap2_group0 (
      .clk    (dom_clk[0]),
      .rst_n  (dom_rst_n),
      .scan_en(dom_se),
      .scan_d (gap2_group0_d),
      .scan_q (gap2_group0_q),
      .x_in   (gap2_group2_x),
      .x_out  (gap2_x),
      .tp_en  (dom_tp_en),
      .tp_obs (unit_obs[UNIT_GAP2_GROUP0])
  );

  cut_delay #(
      .UNIT  (UNIT_GAP3_GROUP2),
      .STAGES(GAP3_STAGES_GROUP2)
  ) u_gap3_group2 (
      .clk    (dom_clk[2]),
      .rst_n  (dom_rst_n),
      .scan_en(dom_se),
      .scan_d (gap3_group2_d),
      .scan_q (gap3_group2_q),
      .x_in   (cell_x_out[14]),
      .x_out  (gap3_group2_x),
      .tp_en  (dom_tp_en),
      .tp_obs (unit_obs[UNIT_GAP3_GROUP2])
  );

  cut_delay #(
      .UNIT  (UNIT_GAP3_GROUP3),
      .STAGES(GAP3_STAGES_GROUP3)
  ) u_gap3_group3 (
      .clk    (dom_clk[3]),
      .rst_n  (dom_rst_n),
      .scan_en(dom_se),
      .scan_d (gap3_group3_d),
      .scan_q (gap3_group3_q),
      .x_in   (gap3_group2_x),
      .x_out  (gap3_x),
      .tp_en  (dom_tp_en),
      .tp_obs (unit_obs[UNIT_GAP3_GROUP3])
  );

  cut_delay #(
      .UNIT  (UNIT_GAP4),
      .STAGES(ROW_GAP)
  ) u_gap4 (
      .clk    (dom_clk[3]),
      .rst_n  (dom_rst_n),
      .scan_en(dom_se),
      .scan_d (gap4_d),
      .scan_q (gap4_q),
      .x_in   (cell_x_out[19]),
      .x_out  (gap4_x),
      .tp_en  (dom_tp_en),
      .tp_obs (unit_obs[UNIT_GAP4])
  );

  // result towards the other domains
  cut_output u_output (
      .clk    (dom_clk[3]),
      .rst_n  (dom_rst_n),
      .scan_en(dom_se),
      .scan_d (output_d),
      .scan_q (output_q),
      .hold_en(dom_hold_en),
      .y_in   (cell_y_out[CELLS-1]),
      .fn_out (fn_out),
      .tp_en  (dom_tp_en),
      .tp_obs (unit_obs[UNIT_OUTPUT])
  );

  always_comb begin
    dom_tp_obs = '0;
    for (int unit = 0; unit < UNITS; unit++) dom_tp_obs |= unit_obs[unit];
  end

  // uncontrolled capture cells
  cut_probe #(
      .WIDTH(PROBE_CELLS_GROUP0)
  ) u_probe0 (
      .clk    (dom_clk[0]),
      .scan_en(dom_se),
      .scan_d (probe0_d),
      .scan_q (probe0_q),
      .probe  (x_probe[PROBE_CELLS_GROUP0-1:0])
  );

  cut_probe #(
      .WIDTH(PROBE_CELLS_GROUP2)
  ) u_probe2 (
      .clk    (dom_clk[2]),
      .scan_en(dom_se),
      .scan_d (probe2_d),
      .scan_q (probe2_q),
      .probe  (x_probe[PROBE_CELLS_GROUP0+:PROBE_CELLS_GROUP2])
  );

  cut_probe #(
      .WIDTH(PROBE_CELLS_GROUP3)
  ) u_probe3 (
      .clk    (dom_clk[3]),
      .scan_en(dom_se),
      .scan_d (probe3_d),
      .scan_q (probe3_q),
      .probe  (x_probe[PROBE_WIDTH-1-:PROBE_CELLS_GROUP3])
  );

endmodule
