interface wtn_diag_if;
  import wtn_pkg::*;

  // sequencer events, one-cycle strobes
  logic slice_fail;
  logic [SLICE_W-1:0] fail_slice;
  logic released;
  logic clear;
  logic session_start;
  logic session_end;
  logic session_complete;
  logic session_invalid;

  // scheduled diagnostic session
  logic request;
  logic [SLICE_W-1:0] slice;
  logic pending;

  // result
  diag_t result;
  logic ev_diag;

  // capture buffer read: data in the cycle after the read strobe
  logic read;
  logic [LEN_W-1:0] read_row;
  logic [DIAG_WORD_W-1:0] read_word;
  logic [31:0] read_data;

  modport seq(
      output slice_fail,
      output fail_slice,
      output released,
      output clear,
      output session_start,
      output session_end,
      output session_complete,
      output session_invalid,
      input request,
      input slice,
      input pending
  );

  modport diag(
      input slice_fail,
      input fail_slice,
      input released,
      input clear,
      input session_start,
      input session_end,
      input session_complete,
      input session_invalid,
      output request,
      output slice,
      output pending,
      output result,
      output ev_diag,
      input read,
      input read_row,
      input read_word,
      output read_data
  );

  modport acc(
      input result,
      input ev_diag,
      output read,
      output read_row,
      output read_word,
      input read_data
  );

endinterface
