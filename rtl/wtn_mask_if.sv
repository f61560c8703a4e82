interface wtn_mask_if;
  import wtn_pkg::*;

  // 1 = chain excluded from compaction
  logic [NUM_CHAINS-1:0] chain_mask;
  logic [NUM_CHAINS-1:0] ate_mask;
  // the slice's observation mask, 1 = point not observed
  logic [NUM_TP-1:0] obs_mask;

  modport xctl(output chain_mask, output ate_mask, output obs_mask);

  modport misr(input chain_mask, input obs_mask);

  modport cmp(input ate_mask);

endinterface
