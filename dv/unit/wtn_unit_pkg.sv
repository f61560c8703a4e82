package wtn_unit_pkg;
  import wtn_pkg::*;

  // reference capture schedule: does group g pulse in train cycle t
  function automatic bit train_pulse(input cfg_capture_t capture, input int unsigned g,
                                     input int unsigned t);
    int unsigned length;
    int unsigned start;
    int unsigned peak;
    int unsigned sum;

    // train length T from the specification, not from the design's train_length
    peak = 0;
    sum  = 0;
    for (int h = 0; h < NUM_GROUPS; h++) begin
      if (!capture.group_mask[h]) begin
        sum += capture.pulses[h];
        if (capture.pulses[h] > peak) peak = capture.pulses[h];
      end
    end
    length = capture.stagger ? sum : peak;

    if (capture.group_mask[g] || t >= length) return 0;
    if (!capture.stagger) return t >= length - capture.pulses[g];
    start = 0;
    for (int h = 0; h < g; h++) if (!capture.group_mask[h]) start += capture.pulses[h];
    return t >= start && t < start + capture.pulses[g];
  endfunction

endpackage
