module wtn_tb_mem #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned LATENCY = 1
) (
    input  logic             clk,
    input  logic             scan_en,
    input  logic             mb_sel,
    input  logic [     11:0] mb_addr,
    input  logic [     31:0] mb_wdata,
    input  logic             mb_we,
    input  logic             mb_re,
    output logic [     31:0] mb_rdata,
    input  logic             fn_we,
    input  logic [     11:0] fn_waddr,
    input  logic [WIDTH-1:0] fn_wdata,
    input  logic [     11:0] fn_raddr,
    output logic [WIDTH-1:0] fn_rdata
);

  localparam int unsigned ADDRESS_BITS = WORDS > 1 ? $clog2(WORDS) : 0;
  localparam int unsigned ROWS = 1 << ADDRESS_BITS;

  // fault kinds, numbered as in the case files
  localparam int STUCK = 0;
  localparam int TRANSITION = 1;
  localparam int INVERSION = 2;
  localparam int IDEMPOTENT = 3;
  localparam int STATE = 4;
  localparam int ADDRESS = 5;
  localparam int STAGE_STUCK = 6;
  localparam int STAGE_HOLD = 7;

  typedef struct {
    int kind;
    int row;
    int bit_index;
    int victim_row;
    int victim_bit;
    int flag;
    int value;
  } fault_t;

  fault_t faults[$];
  logic [WIDTH-1:0] cells[ROWS];
  logic [WIDTH-1:0] stage0 = '0;
  logic [WIDTH-1:0] stage1 = '0;
  logic [WIDTH-1:0] port = '0;
  int unsigned changes;

  // bus samples with the select bit set, for the trace check
  typedef struct {
    longint half;
    bit we;
    bit re;
    logic [11:0] addr;
    logic [31:0] wdata;
  } sample_t;

  bit recording;
  sample_t samples[$];
  longint unsigned bus_edges;
  longint unsigned bus_reads;
  longint unsigned bus_writes;
  longint unsigned hold_edges;

  function automatic void fill(logic [31:0] word);
    for (int row = 0; row < int'(ROWS); row++) cells[row] = WIDTH'(word);
    changes++;
  endfunction

  function automatic void clear_faults();
    faults.delete();
    refresh_port();
  endfunction

  function automatic bit add_fault(int kind, int row, int bit_index, int victim_row, int victim_bit, int flag,
                                   int value);
    fault_t fault;
    if (kind < STUCK || kind > STAGE_HOLD) return 0;
    if ((kind == STAGE_STUCK || kind == STAGE_HOLD) && LATENCY != 2) return 0;
    if (kind != ADDRESS && kind != STAGE_HOLD && (bit_index < 0 || bit_index >= int'(WIDTH))) return 0;
    if (kind == ADDRESS && (bit_index < 0 || bit_index >= int'(ADDRESS_BITS))) return 0;
    if (kind <= STATE && (row < 0 || row >= int'(ROWS))) return 0;
    if (kind >= INVERSION && kind <= STATE
        && (victim_row < 0 || victim_row >= int'(ROWS) || victim_bit < 0 || victim_bit >= int'(WIDTH)))
      return 0;
    fault = '{kind, row, bit_index, victim_row, victim_bit, flag, value};
    faults.push_back(fault);
    refresh_port();
    return 1;
  endfunction

  function automatic void start_recording();
    samples.delete();
    bus_edges = 0;
    bus_reads = 0;
    bus_writes = 0;
    hold_edges = 0;
    recording = 1;
  endfunction

  function automatic void stop_recording();
    recording = 0;
  endfunction

  // word access through the faulty decoder and cells
  function automatic int unsigned row_of(logic [11:0] address);
    int unsigned row;
    row = int'(address) & (ROWS - 1);
    foreach (faults[n])
      if (faults[n].kind == ADDRESS) begin
        if (faults[n].value != 0) row |= 1 << faults[n].bit_index;
        else row &= ~(1 << faults[n].bit_index);
      end
    return row;
  endfunction

  function automatic logic [WIDTH-1:0] forced(int unsigned row, logic [WIDTH-1:0] word);
    foreach (faults[n])
      if (faults[n].kind == STUCK && faults[n].row == int'(row)) word[faults[n].bit_index] = faults[n].value != 0;
    return word;
  endfunction

  function automatic logic [WIDTH-1:0] load(int unsigned row);
    return forced(row, cells[row]);
  endfunction

  function automatic logic bit_of(int unsigned row, int unsigned bit_index);
    logic [WIDTH-1:0] word;
    word = load(row);
    return word[bit_index];
  endfunction

  function automatic void set_cell(int unsigned row, int unsigned bit_index, logic value);
    logic [WIDTH-1:0] word;
    word = cells[row];
    word[bit_index] = value;
    cells[row] = forced(row, word);
  endfunction

  // cells first, then couplings of this aggressor word in fault order, then state couplings
  function automatic void store(int unsigned row, logic [WIDTH-1:0] data);
    logic [WIDTH-1:0] old;
    logic [WIDTH-1:0] word;
    logic was;
    logic now;
    old = load(row);
    word = data;
    foreach (faults[n])
      if (faults[n].kind == TRANSITION && faults[n].row == int'(row)) begin
        was = old[faults[n].bit_index];
        now = word[faults[n].bit_index];
        if (faults[n].flag != 0 && !was && now) word[faults[n].bit_index] = 1'b0;
        else if (faults[n].flag == 0 && was && !now) word[faults[n].bit_index] = 1'b1;
      end
    word = forced(row, word);
    cells[row] = word;
    foreach (faults[n])
      if ((faults[n].kind == INVERSION || faults[n].kind == IDEMPOTENT) && faults[n].row == int'(row)) begin
        was = old[faults[n].bit_index];
        now = word[faults[n].bit_index];
        if (was != now && now == (faults[n].flag != 0)) begin
          if (faults[n].kind == INVERSION)
            set_cell(faults[n].victim_row, faults[n].victim_bit, !bit_of(faults[n].victim_row, faults[n].victim_bit));
          else set_cell(faults[n].victim_row, faults[n].victim_bit, faults[n].value != 0);
        end
      end
    foreach (faults[n])
      if (faults[n].kind == STATE && bit_of(faults[n].row, faults[n].bit_index) == (faults[n].flag != 0))
        set_cell(faults[n].victim_row, faults[n].victim_bit, faults[n].value != 0);
  endfunction

  function automatic logic [WIDTH-1:0] port_value();
    logic [WIDTH-1:0] word;
    word = LATENCY == 2 ? stage1 : stage0;
    foreach (faults[n]) if (faults[n].kind == STAGE_STUCK) word[faults[n].bit_index] = faults[n].value != 0;
    return word;
  endfunction

  function automatic void refresh_port();
    port = port_value();
    changes++;
  endfunction

  function automatic bit holds_at_capture();
    foreach (faults[n]) if (faults[n].kind == STAGE_HOLD) return 1;
    return 0;
  endfunction

  // half periods of clk_sys from time 0: rising edge k at 2k, the falling edge before it at 2k - 1
  function automatic longint half_now();
    return (longint'($realtime) + wtn_tb_pkg::SYS_HALF / 2) / wtn_tb_pkg::SYS_HALF + 1;
  endfunction

  // The second read stage moves at every clock edge, and the read register loads only at bus
  // reads, so the data of a read at edge k is at the port from edge k + LATENCY - 1 on. The port
  // changes by a nonblocking update, because the block samples it on the same clk_sys edge.
  always @(posedge clk) begin
    if (mb_sel) begin
      if (recording) begin
        samples.push_back('{half_now(), mb_we, mb_re, mb_addr, mb_wdata});
        bus_edges++;
        if (mb_re) bus_reads++;
        if (mb_we) bus_writes++;
      end
      if (LATENCY == 2) begin
        if (scan_en || !holds_at_capture()) stage1 = stage0;
        else if (recording) hold_edges++;
      end
      if (mb_re) stage0 = load(row_of(mb_addr));
      if (mb_we) store(row_of(mb_addr), mb_wdata[WIDTH-1:0]);
    end else begin
      if (LATENCY == 2) stage1 = stage0;
      if (fn_we) store(row_of(fn_waddr), fn_wdata);
    end
    port <= port_value();
    changes <= changes + 1;
  end

  always_comb begin
    mb_rdata = '0;
    mb_rdata[WIDTH-1:0] = port;
  end

  // asynchronous functional read, evaluated again now every change of the cells
  always @(fn_raddr or changes) fn_rdata = load(row_of(fn_raddr));

  initial fill('0);

endmodule
