  // Defects are applied by overwriting the captured flop a quarter period after
  // the capture edge, so the shift path of the chain stays intact.
  bit defect_stuck;
  bit defect_slow;
  int unsigned defect_hits;

  // stuck-at-1 on the functional input of cell 8 shift stage 1 valid (group 1)
  // slow-to-rise on the functional input of cell 15 shift stage 1 valid (group 2)
  logic se_before;
  logic [1:0] slow_input;

  always @(posedge clk_sys) begin
    logic se_at_edge;
    logic [1:0] clk_at_edge;
    se_at_edge = se_before;
    #(SYS_HALF / 2);
    clk_at_edge = {dom_clk[2], dom_clk[1]};
    if (defect_stuck && clk_at_edge[0] && !se_at_edge) begin
      if (!u_cut.g_cell[8].u_cell.state_q.shift[1].valid) defect_hits++;
      u_cut.g_cell[8].u_cell.state_q.shift[1].valid = 1'b1;
    end
    if (defect_slow && clk_at_edge[1] && !se_at_edge && slow_input == 2'b01) begin
      if (u_cut.g_cell[15].u_cell.state_q.shift[1].valid) defect_hits++;
      u_cut.g_cell[15].u_cell.state_q.shift[1].valid = 1'b0;
    end
    se_before = dom_se;
    slow_input = {slow_input[0], u_cut.g_cell[15].u_cell.state_q.shift[0].valid};
  end
