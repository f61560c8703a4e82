interface wtn_mask_if;
  import wtn_pkg::*;

  // 1 = chain excluded from compaction
  logic [NUM_CHAINS-1:0] chain_mask;
  logic [NUM_CHAINS-1:0] ate_mask;

  modport xctl(output chain_mask, output ate_mask);

  modport misr(input chain_mask);

  modport cmp(input ate_mask);

endinterface
