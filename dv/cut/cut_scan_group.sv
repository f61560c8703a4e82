module cut_scan_group
  import cut_pkg::*;
(
    input  logic [GROUP_CHAINS-1:0] scan_in,
    output logic [GROUP_CHAINS-1:0] scan_out,
    input  logic [ GROUP_CELLS-1:0] cells_q,
    output logic [ GROUP_CELLS-1:0] cells_d
);

  // chain c of the group holds cells_q[c*CHAIN_LENGTH +: CHAIN_LENGTH], cell 0 at the head
  for (genvar chain = 0; chain < GROUP_CHAINS; chain++) begin : g_chain
    localparam int unsigned BASE = chain * CHAIN_LENGTH;
    assign cells_d[BASE+:CHAIN_LENGTH] = {cells_q[BASE+:CHAIN_LENGTH-1], scan_in[chain]};
    assign scan_out[chain] = cells_q[BASE+CHAIN_LENGTH-1];
  end

endmodule
