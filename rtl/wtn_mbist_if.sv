interface wtn_mbist_if;
  import wtn_pkg::*;

  // session start: the kind, and the segment n of a one-slice session
  logic start;
  logic keyon;
  logic [SLICE_W-1:0] segment;
  // results cleared by CLEAR and by an accepted start of any session
  logic clear;
  // every group shifts at the edge after next, as wtn_occ_if.shift
  logic shift;
  // one cycle ahead of shift
  logic shift_early;
  // slice load at the edge that ends this cycle, with the slice's index
  logic slice_load;
  logic [SLICE_W-1:0] slice_index;
  // x0 comes two edges after the edge that ends this cycle, or one edge after it with
  // exit_late (a wake abort, seen through its synchronizer)
  logic exit;
  logic exit_late;

  // one-cycle strobes back, fail with the index of the slice in whose span the compare came
  logic fail;
  logic [SLICE_W-1:0] fail_slice;
  logic stop_request;
  logic done;

  modport seq(
      output start,
      output keyon,
      output segment,
      output clear,
      output shift,
      output shift_early,
      output slice_load,
      output slice_index,
      output exit,
      output exit_late,
      input fail,
      input fail_slice,
      input stop_request,
      input done
  );

  modport mbist(
      input start,
      input keyon,
      input segment,
      input clear,
      input shift,
      input shift_early,
      input slice_load,
      input slice_index,
      input exit,
      input exit_late,
      output fail,
      output fail_slice,
      output stop_request,
      output done
  );

endinterface
