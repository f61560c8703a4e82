interface wtn_gold_if;
  import wtn_pkg::*;

  // record-set requests from the sequencer
  logic fetch;
  logic [SLICE_W-1:0] fetch_slice;
  logic consume;
  logic cancel;

  // head of the two-entry record-set queue
  logic rec_ready;
  logic rec_error;
  logic [SLICE_W-1:0] rec_slice;
  logic [LFSR_WIDTH-1:0] rec_seed;
  logic [NUM_CHAINS-1:0] rec_mask;
  logic [LFSR_WIDTH-1:0] rec_golden;
  // test-point words of the seed record: 0 and all ones with CFG_TP.TP_ENABLE clear
  logic [NUM_TP-1:0] rec_tp_en;
  logic [NUM_TP-1:0] rec_obs_mask;

  // interval records for the diagnostic session
  logic int_start;
  logic [SLICE_W-1:0] int_slice;
  logic [INTERVAL_W:0] int_count;
  logic int_consume;
  logic int_ready;
  logic int_primed;
  logic int_error;
  logic [LFSR_WIDTH-1:0] int_sig;

  // fetch state
  logic busy;
  logic otp_open;
  logic err_now;
  logic [SLICE_W-1:0] err_slice;

  modport seq(
      output fetch,
      output fetch_slice,
      output consume,
      output cancel,
      input rec_ready,
      input rec_error,
      input rec_slice,
      input rec_seed,
      input rec_mask,
      input rec_golden,
      input rec_tp_en,
      input rec_obs_mask,
      output int_start,
      output int_slice,
      output int_count,
      output int_consume,
      input int_ready,
      input int_primed,
      input int_error,
      input int_sig,
      input busy,
      input otp_open,
      input err_now,
      input err_slice
  );

  modport gold(
      input fetch,
      input fetch_slice,
      input consume,
      input cancel,
      output rec_ready,
      output rec_error,
      output rec_slice,
      output rec_seed,
      output rec_mask,
      output rec_golden,
      output rec_tp_en,
      output rec_obs_mask,
      input int_start,
      input int_slice,
      input int_count,
      input int_consume,
      output int_ready,
      output int_primed,
      output int_error,
      output int_sig,
      output busy,
      output otp_open,
      output err_now,
      output err_slice
  );

endinterface
