module wtn_mbist
  import wtn_pkg::*;
(
    input logic clk,
    input logic clk_n,
    input logic rst,

    wtn_mbist_if.mbist mbist_if,
    wtn_occ_if.mbist occ_if,
    wtn_ctrl_if.mbist ctrl_if,

    output logic [MB_MEMORIES-1:0] dom_mb_sel,
    output logic [MB_ADDR_W-1:0] dom_mb_addr,
    output logic [MB_DATA_W-1:0] dom_mb_wdata,
    output logic dom_mb_we,
    output logic dom_mb_re,
    input logic [MB_DATA_W-1:0] dom_mb_rdata
);

  localparam int unsigned SEGMENTS_W = 15;

  typedef enum logic [2:0] {
    ITEM_IDLE,
    ITEM_SELECT,
    ITEM_OPS,
    ITEM_TAIL,
    ITEM_DONE
  } item_state_t;

  // one bus operation with what the compare and the status need of it
  typedef struct packed {
    logic [MB_MEMORIES-1:0] sel;
    logic we;
    logic re;
    logic [MB_ADDR_W-1:0] addr;
    logic [MB_DATA_W-1:0] data;
    logic falling;
    logic [1:0] group;
    logic latency2;
    logic address_test;
    logic [1:0] memory;
    logic [3:0] step;
    logic [1:0] index;
    logic last_edge;
  } issue_t;

  // a read in flight
  typedef struct packed {
    logic valid;
    logic [1:0] left;
    mb_position_t position;
  } read_t;

  typedef struct packed {
    logic [MB_MEMORIES-1:0] sel;
    logic we;
    logic re;
    logic [MB_ADDR_W-1:0] addr;
    logic [MB_DATA_W-1:0] data;
  } bus_t;

  // configuration
  logic [MB_MEMORIES-1:0] enable;
  logic stop_on_fail;
  logic [MB_WORDS_W-1:0] seg_words;
  mbist_mem_t [MB_MEMORIES-1:0] memories;
  logic [3:0] element_count;
  logic background;
  mbist_elem_t [MB_ELEMENTS-1:0] elements;
  logic [NUM_GROUPS-1:0] phase;

  // results
  mb_position_t launch_position;
  mbist_status0_t status0;
  logic [MB_DATA_W-1:0] status1;
  mbist_status2_t status2;
  logic status_fail;

  // session
  logic keyon;
  logic halt;
  logic flush;
  logic x0_late;
  logic [SLICE_W-1:0] slice;
  logic step_now;

  // segment of a one-slice session
  logic [3:0] segment_shift;
  logic [MB_MEMORIES-1:0][SEGMENTS_W-1:0] segment_count;
  logic [MB_MEMORIES-1:0][SEGMENTS_W-1:0] segment_below;
  logic [MB_MEMORIES-1:0][SEGMENTS_W-1:0] segment_count_q;
  logic [MB_MEMORIES-1:0][SEGMENTS_W-1:0] segment_below_q;
  logic [3:0] segment_shift_q;
  logic [MB_ADDR_W-1:0] segment_offset_next;
  logic [MB_ADDR_W-1:0] segment_offset;
  logic [1:0] segment_memory_next;
  logic [MB_ADDR_W-1:0] segment_base_next;
  logic [MB_ADDR_W-1:0] segment_last_next;
  logic [1:0] segment_memory;
  logic [MB_ADDR_W-1:0] segment_base;
  logic [MB_ADDR_W-1:0] segment_last;

  // item list
  item_state_t item_state;
  logic item_address_test;
  logic [1:0] item_memory;
  logic [MB_ADDR_W-1:0] item_base;
  logic [MB_ADDR_W-1:0] item_last;
  logic [MB_DATA_W-1:0] item_mask;
  logic item_latency2;
  logic [1:0] item_group;
  logic item_falling;
  logic [3:0] item_bits;
  logic [MB_MEMORIES-1:0] after_mask;
  logic next_found;
  logic [1:0] next_memory;
  logic load_item;
  logic load_address_test;
  logic [1:0] load_memory;
  logic load_found;
  logic load_segment;
  logic item_end;
  logic item_final;

  // position in the item
  logic [3:0] step;
  logic [1:0] index;
  logic [MB_ADDR_W-1:0] address;
  logic tail_count;
  logic [1:0] code;
  logic last_index;
  logic last_address;
  logic last_step;
  logic [3:0] step_next;
  logic [MB_DATA_W-1:0] pattern;
  logic [MB_ADDR_W-1:0] far_address;

  // issue and bus registers
  issue_t operation;
  issue_t issue;
  issue_t held;
  issue_t launch;
  issue_t issue_clear;
  logic clear_pending;
  bus_t rise_bus;
  bus_t fall_bus;
  bus_t bus_next;
  bus_t fall_lines;
  bus_t rise_lines;
  logic rise_shared;
  bus_t bus;
  logic shift_next;
  logic [MB_MEMORIES-1:0] memory_falling;

  // compare
  logic shift_now;
  logic clock_edge;
  read_t [1:0] reads;
  read_t arrival;
  logic compare_due;
  logic compare_falling;
  mb_position_t compare_position;
  logic compare_value;
  logic [MB_DATA_W-1:0] compare_pattern;
  logic [MB_DATA_W-1:0] expected;
  logic [MB_DATA_W-1:0] expected_mask;
  logic [SLICE_W-1:0] compare_slice;
  logic [MB_DATA_W-1:0] rdata_rise;
  logic [MB_DATA_W-1:0] rdata_fall;
  logic [MB_DATA_W-1:0] rdata_fall_late;
  logic diff_valid;
  logic [MB_DATA_W-1:0] diff;
  mb_position_t diff_position;
  logic [SLICE_W-1:0] diff_slice;
  logic finished;
  logic [1:0] read_group;
  logic read_falling;

  assign enable = ctrl_if.cfg.mbist.cfg.enable;
  assign stop_on_fail = ctrl_if.cfg.mbist.cfg.stop_on_fail;
  assign seg_words = ctrl_if.cfg.mbist.cfg.seg_words;
  assign memories = ctrl_if.cfg.mbist.mem;
  assign element_count = ctrl_if.cfg.mbist.march.elements;
  assign background = ctrl_if.cfg.mbist.march.background;
  assign elements = ctrl_if.cfg.mbist.elem;
  assign phase = ctrl_if.cfg.shift.phase;

  // lowest set bit
  function automatic logic [1:0] lowest(input logic [MB_MEMORIES-1:0] bits);
    lowest = '0;
    for (int m = MB_MEMORIES - 1; m >= 0; m--) begin
      if (bits[m]) lowest = 2'(m);
    end
  endfunction

  function automatic logic [MB_DATA_W-1:0] width_mask(input logic [5:0] width);
    width_mask = '0;
    for (int b = 0; b < MB_DATA_W; b++) begin
      width_mask[b] = 6'(b) < width;
    end
  endfunction

  // segment of a one-slice session
  // The segment counts and their running sums are registered from the configuration, which
  // holds while a command waits, and the base and bound follow the segment by one more
  // register. The segment item starts long after the start strobe, so three short stages
  // replace one long path from the configuration registers.
  always_comb begin
    logic [SEGMENTS_W-1:0] sum;
    segment_shift = '0;
    for (int b = 0; b < MB_WORDS_W; b++) begin
      if (seg_words[b]) segment_shift = 4'(b);
    end
    sum = '0;
    for (int m = 0; m < MB_MEMORIES; m++) begin
      segment_count[m] = enable[m]
          ? SEGMENTS_W'((SEGMENTS_W'(memories[m].words) + SEGMENTS_W'(seg_words) - 1'b1) >> segment_shift) : '0;
      segment_below[m] = sum;
      sum = sum + segment_count[m];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      segment_count_q <= '0;
      segment_below_q <= '0;
      segment_shift_q <= '0;
    end else begin
      segment_count_q <= segment_count;
      segment_below_q <= segment_below;
      segment_shift_q <= segment_shift;
    end
  end

  always_comb begin
    segment_memory_next = '0;
    segment_offset_next = '0;
    for (int m = 0; m < MB_MEMORIES; m++) begin
      if (SEGMENTS_W'(mbist_if.segment) >= segment_below_q[m] &&
          SEGMENTS_W'(mbist_if.segment) < segment_below_q[m] + segment_count_q[m]) begin
        segment_memory_next = 2'(m);
        segment_offset_next = MB_ADDR_W'(SEGMENTS_W'(mbist_if.segment) - segment_below_q[m]);
      end
    end
  end

  always_comb begin
    logic [SEGMENTS_W:0] bound;
    segment_base_next = MB_ADDR_W'((SEGMENTS_W + 1)'(segment_offset) << segment_shift_q);
    bound = (SEGMENTS_W + 1)'(segment_base_next) + (SEGMENTS_W + 1)'(seg_words);
    if (bound > (SEGMENTS_W + 1)'(memories[segment_memory].words)) begin
      bound = (SEGMENTS_W + 1)'(memories[segment_memory].words);
    end
    segment_last_next = MB_ADDR_W'(bound - 1'b1);
  end

  // next item
  assign after_mask = enable & ~((4'b0010 << item_memory) - 4'b0001);
  assign next_found = |after_mask;
  assign next_memory = lowest(after_mask);

  assign item_end = step_now && item_state == ITEM_TAIL && (tail_count || !item_latency2);
  assign item_final = !item_address_test && (!keyon || !next_found);

  always_comb begin
    load_item = 1'b0;
    load_address_test = 1'b0;
    load_segment = 1'b0;
    load_memory = '0;
    load_found = 1'b0;
    if (mbist_if.start) begin
      load_item = 1'b1;
      load_address_test = !mbist_if.keyon;
      load_memory = lowest(enable);
      load_found = |enable;
    end else if (item_end) begin
      load_item = 1'b1;
      if (item_address_test && next_found) begin
        load_address_test = 1'b1;
        load_memory = next_memory;
        load_found = 1'b1;
      end else if (item_address_test) begin
        load_segment = 1'b1;
        load_memory = segment_memory;
        load_found = 1'b1;
      end else if (keyon && next_found) begin
        load_memory = next_memory;
        load_found = 1'b1;
      end
    end
  end

  // session
  assign step_now = mbist_if.shift_early && !halt && !mbist_if.exit;

  always_ff @(posedge clk) begin
    if (rst) begin
      keyon <= 1'b0;
      halt <= 1'b1;
      flush <= 1'b1;
      slice <= '0;
      segment_memory <= '0;
      segment_offset <= '0;
      segment_base <= '0;
      segment_last <= '0;
    end else begin
      segment_base <= segment_base_next;
      segment_last <= segment_last_next;
      if (mbist_if.start) begin
        keyon <= mbist_if.keyon;
        halt <= !(|enable);
        flush <= !(|enable);
        segment_memory <= segment_memory_next;
        segment_offset <= segment_offset_next;
      end else begin
        if (mbist_if.exit) halt <= 1'b1;
        flush <= halt;
      end
      if (mbist_if.slice_load) slice <= mbist_if.slice_index;
    end
  end

  // item walk
  always_ff @(posedge clk) begin
    if (rst) begin
      item_state <= ITEM_IDLE;
      item_address_test <= 1'b0;
      item_memory <= '0;
      item_base <= '0;
      item_last <= '0;
      item_mask <= '0;
      item_latency2 <= 1'b0;
      item_group <= '0;
      item_falling <= 1'b0;
      item_bits <= '0;
    end else if (load_item) begin
      if (!load_found) begin
        item_state <= mbist_if.start ? ITEM_IDLE : ITEM_DONE;
      end else begin
        item_state <= ITEM_SELECT;
        item_address_test <= load_address_test;
        item_memory <= load_memory;
        item_mask <= width_mask(memories[load_memory].width);
        item_latency2 <= memories[load_memory].latency == 2'd2;
        item_group <= memories[load_memory].group;
        item_falling <= phase[memories[load_memory].group];
        item_bits <= mb_address_bits(memories[load_memory].words);
        if (load_segment) begin
          item_base <= segment_base;
          item_last <= segment_last;
        end else begin
          item_base <= '0;
          item_last <= MB_ADDR_W'(memories[load_memory].words - MB_WORDS_W'(1));
        end
      end
    end else if (halt && flush) begin
      item_state <= ITEM_IDLE;
    end else if (step_now) begin
      case (item_state)
        ITEM_SELECT: item_state <= (item_address_test && item_bits == '0) ? ITEM_TAIL : ITEM_OPS;
        ITEM_OPS: if (last_index && last_address && last_step) item_state <= ITEM_TAIL;
        default: ;
      endcase
    end
  end

  // operation at the current position
  assign code = elements[step[2:0]].codes[index];
  assign pattern = background ? (address[0] ? {16{2'b01}} : {16{2'b10}}) : '0;
  assign far_address = MB_ADDR_W'(1) << step;
  assign last_index = item_address_test ? (index == 2'd3) : (3'(index) + 3'd1 >= elements[step[2:0]].ops);
  assign last_address = item_address_test || (elements[step[2:0]].order ? address == item_base : address == item_last);
  assign last_step = item_address_test ? (step + 4'd1 >= item_bits) : (step + 4'd1 >= element_count);
  assign step_next = step + 4'd1;

  always_comb begin
    operation = '0;
    operation.sel = 4'b0001 << item_memory;
    operation.falling = item_falling;
    operation.group = item_group;
    operation.latency2 = item_latency2;
    operation.address_test = item_address_test;
    operation.memory = item_memory;
    operation.step = step;
    operation.index = index;
    if (item_address_test) begin
      operation.we = !index[1];
      operation.re = index[1];
      operation.addr = index[0] ? far_address : '0;
      operation.data = index[0] ? item_mask : '0;
    end else begin
      operation.we = code[1];
      operation.re = !code[1];
      operation.addr = address;
      operation.data = (pattern ^ {MB_DATA_W{code[0]}}) & item_mask;
    end
  end

  assign launch_position = '{
      address: launch.addr,
      operation: launch.index,
      step: launch.step,
      memory: launch.memory,
      address_test: launch.address_test
  };

  // position counters
  always_ff @(posedge clk) begin
    if (rst) begin
      step <= '0;
      index <= '0;
      address <= '0;
      tail_count <= 1'b0;
    end else if (step_now) begin
      case (item_state)
        ITEM_SELECT: begin
          step <= '0;
          index <= '0;
          address <= elements[0].order ? item_last : item_base;
          tail_count <= 1'b0;
        end
        ITEM_OPS: begin
          if (!last_index) begin
            index <= index + 2'd1;
          end else begin
            index <= '0;
            if (!last_address) begin
              address <= elements[step[2:0]].order ? address - 1'b1 : address + 1'b1;
            end else begin
              step <= step_next;
              address <= elements[step_next[2:0]].order ? item_last : item_base;
            end
          end
        end
        ITEM_TAIL: tail_count <= !tail_count;
        default: ;
      endcase
    end
  end

  // A cleared bus keeps the phase and group of the memory it deselects, so that its select
  // and its other lines fall on the same edge.
  always_comb begin
    issue_clear = '0;
    issue_clear.falling = issue.falling;
    issue_clear.group = issue.group;
  end

  // issue registers, two edges ahead of the operation edge
  // They are cleared the cycle after the last tail edge is issued, so the memory is
  // deselected before a capture pulse that follows its last tail edge.
  always_ff @(posedge clk) begin
    if (rst) begin
      issue <= '0;
      clear_pending <= 1'b0;
    end else begin
      clear_pending <= 1'b0;
      issue.we <= 1'b0;
      issue.re <= 1'b0;
      issue.last_edge <= 1'b0;
      if (mbist_if.start) begin
        issue <= '0;
      end else if (mbist_if.exit || clear_pending) begin
        issue <= issue_clear;
      end else if (step_now) begin
        case (item_state)
          ITEM_SELECT: issue <= issue_clear;
          ITEM_OPS: issue <= operation;
          ITEM_TAIL: begin
            issue.sel <= operation.sel;
            issue.falling <= operation.falling;
            issue.group <= operation.group;
            if (item_end) begin
              clear_pending <= 1'b1;
              issue.last_edge <= item_final;
            end
          end
          default: issue <= issue_clear;
        endcase
      end
    end
  end

  // bus registers
  // Every line is the XOR of a rising and a falling register, and in each period at most one
  // of them moves, so each change is launched on the kind of edge that next samples the line.
  // A line of a falling-phase memory moves on the falling edge ahead of its shifts, on the
  // rising edge ahead of its capture pulses and after x0, and holds through slice boundaries.
  always_ff @(posedge clk) begin
    if (rst) begin
      shift_next <= 1'b0;
    end else begin
      shift_next <= mbist_if.shift_early;
    end
  end

  // A late exit comes after the operation for the pulse at x0 has been issued. It is dropped
  // here, before any memory can sample it, and the select is cleared with it.
  assign launch = mbist_if.exit_late ? issue_clear : issue;
  assign bus_next = {launch.sel, launch.we, launch.re, launch.addr, launch.data};
  assign rise_shared = !issue.falling || (!shift_next && (halt || occ_if.capture_early[issue.group]));

  always_comb begin
    for (int m = 0; m < MB_MEMORIES; m++) begin
      memory_falling[m] = phase[memories[m].group];
      rise_lines.sel[m] = !memory_falling[m] || (!shift_next && (halt || occ_if.capture_early[memories[m].group]));
    end
    rise_lines.we = rise_shared;
    rise_lines.re = rise_shared;
    rise_lines.addr = {MB_ADDR_W{rise_shared}};
    rise_lines.data = {MB_DATA_W{rise_shared}};
    fall_lines.sel = {MB_MEMORIES{shift_next}} & memory_falling;
    fall_lines.we = shift_next && issue.falling;
    fall_lines.re = shift_next && issue.falling;
    fall_lines.addr = {MB_ADDR_W{shift_next && issue.falling}};
    fall_lines.data = {MB_DATA_W{shift_next && issue.falling}};
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      held <= '0;
      rise_bus <= '0;
    end else begin
      held <= launch;
      rise_bus <= (rise_bus & ~rise_lines) | ((bus_next ^ fall_bus) & rise_lines);
    end
  end

  always_ff @(posedge clk_n) begin
    if (rst) begin
      fall_bus <= '0;
    end else begin
      fall_bus <= (fall_bus & ~fall_lines) | ((bus_next ^ rise_bus) & fall_lines);
    end
  end

  // The reset clears the two registers on different edges, so in between their XOR could show
  // any mix of old lines, two selects included. The bus is held at 0 through the reset instead.
  assign bus = rst ? '0 : rise_bus ^ fall_bus;

  // the shared lines move with the select, and are forced to 0 without one
  assign dom_mb_sel = bus.sel;
  assign dom_mb_we = bus.we && bus.sel != '0;
  assign dom_mb_re = bus.re && bus.sel != '0;
  assign dom_mb_addr = bus.sel != '0 ? bus.addr : '0;
  assign dom_mb_wdata = bus.sel != '0 ? bus.data : '0;

  // clock edges of the memory in the pipeline, in the cycle that ends at the edge
  always_ff @(posedge clk) begin
    if (rst) begin
      shift_now <= 1'b0;
    end else begin
      shift_now <= mbist_if.shift;
    end
  end

  // after a late exit the cycle that ends at x0 takes no compare, as flush does after an exit
  // two edges ahead
  always_ff @(posedge clk) begin
    if (rst) begin
      x0_late <= 1'b0;
    end else begin
      x0_late <= mbist_if.exit_late;
    end
  end

  assign clock_edge = !flush && !x0_late && (shift_now || occ_if.capture_pulse[read_group]);

  always_comb begin
    arrival = '0;
    arrival.valid = 1'b1;
    arrival.left = held.latency2 ? 2'd2 : 2'd1;
    arrival.position = '{
        address: held.addr,
        operation: held.index,
        step: held.step,
        memory: held.memory,
        address_test: held.address_test
    };
  end

  // read pipeline
  // An entry issued at clock edge k is compared at k + L. Entries of one item share L, so
  // only the older one can be due.
  always_ff @(posedge clk) begin
    read_t [1:0] next;
    logic due;
    if (rst || flush) begin
      reads <= '0;
      compare_due <= 1'b0;
      compare_falling <= 1'b0;
      compare_position <= '0;
      compare_slice <= '0;
    end else begin
      next = reads;
      due = 1'b0;
      if (clock_edge) begin
        for (int r = 0; r < 2; r++) begin
          if (next[r].valid) next[r].left = next[r].left - 2'd1;
        end
        if (next[0].valid && next[0].left == '0) begin
          due = 1'b1;
          compare_position <= next[0].position;
          compare_slice <= slice;
          compare_falling <= shift_now && read_falling;
          next[0] = next[1];
          next[1] = '0;
        end
        if (shift_now && held.re) begin
          if (next[0].valid) begin
            next[1] = arrival;
          end else begin
            next[0] = arrival;
          end
        end
      end
      compare_due <= due;
      reads <= next;
    end
  end

  // group and phase of the memory whose reads are in flight
  always_ff @(posedge clk) begin
    if (rst) begin
      read_group <= '0;
      read_falling <= 1'b0;
    end else if (|held.sel) begin
      read_group <= held.group;
      read_falling <= held.falling;
    end
  end

  // read data, sampled on both edges
  // A falling-edge sample is taken again on the next rising edge, so both kinds reach the
  // compare in the same cycle.
  always_ff @(posedge clk_n) begin
    if (rst) begin
      rdata_fall <= '0;
    end else begin
      rdata_fall <= dom_mb_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      rdata_rise <= '0;
      rdata_fall_late <= '0;
    end else begin
      rdata_rise <= dom_mb_rdata;
      rdata_fall_late <= rdata_fall;
    end
  end

  // expected word of the read at the compare stage
  // It is formed again from the read's position and the configuration, which holds through
  // the session, rather than carried with the read through the pipeline.
  assign compare_value = elements[compare_position.step[2:0]].codes[compare_position.operation][0];
  assign compare_pattern = background ? (compare_position.address[0] ? {16{2'b01}} : {16{2'b10}}) : '0;
  assign expected_mask = width_mask(memories[compare_position.memory].width);

  always_comb begin
    if (compare_position.address_test) begin
      expected = {MB_DATA_W{compare_position.operation[0]}};
    end else begin
      expected = compare_pattern ^ {MB_DATA_W{compare_value}};
    end
  end

  // compare
  always_ff @(posedge clk) begin
    if (rst) begin
      diff_valid <= 1'b0;
      diff <= '0;
      diff_position <= '0;
      diff_slice <= '0;
    end else begin
      diff_valid <= compare_due;
      diff <= ((compare_falling ? rdata_fall_late : rdata_rise) ^ expected) & expected_mask;
      diff_position <= compare_position;
      diff_slice <= compare_slice;
    end
  end

  // results
  always_ff @(posedge clk) begin
    if (rst) begin
      mbist_if.fail <= 1'b0;
      mbist_if.fail_slice <= '0;
      mbist_if.stop_request <= 1'b0;
      mbist_if.done <= 1'b0;
      status0 <= '0;
      status1 <= '0;
      status2 <= '0;
      status_fail <= 1'b0;
      finished <= 1'b0;
    end else begin
      mbist_if.fail <= 1'b0;
      mbist_if.stop_request <= 1'b0;
      mbist_if.done <= 1'b0;
      if (mbist_if.clear || mbist_if.start) begin
        status0 <= '0;
        status1 <= '0;
        status2 <= '0;
        status_fail <= 1'b0;
        finished <= 1'b0;
        if (mbist_if.start && !mbist_if.keyon && |enable) status2.segment <= mbist_if.segment;
      end else begin
        if (diff_valid && |diff) begin
          mbist_if.fail <= 1'b1;
          mbist_if.fail_slice <= diff_slice;
          mbist_if.stop_request <= keyon && stop_on_fail;
          status_fail <= 1'b1;
          if (!status0.valid) begin
            status0.valid <= 1'b1;
            status0.position <= diff_position;
            status0.slice <= diff_slice;
            status1 <= diff;
          end
        end
        if (launch.we || launch.re) begin
          status2.issued <= 1'b1;
          status2.position <= launch_position;
        end
        if (clock_edge && shift_now && held.last_edge) finished <= 1'b1;
        if (finished && !reads[0].valid && !compare_due && !status2.complete) begin
          status2.complete <= 1'b1;
          mbist_if.done <= 1'b1;
        end
      end
    end
  end

  assign ctrl_if.mbist_fail = status_fail;
  assign ctrl_if.mbist_status0 = status0;
  assign ctrl_if.mbist_status1 = status1;
  assign ctrl_if.mbist_status2 = status2;

  // the write strobe and data of a held operation are not compared
  // verilator lint_off UNUSEDSIGNAL
  logic held_unused;
  assign held_unused = ^{held.we, held.data};
  // verilator lint_on UNUSEDSIGNAL

endmodule
