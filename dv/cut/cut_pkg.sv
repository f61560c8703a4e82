package cut_pkg;

  // scan geometry seen by the block
  localparam int unsigned GROUPS = 4;
  localparam int unsigned CHAINS = 160;
  localparam int unsigned CHAIN_LENGTH = 150;
  localparam int unsigned GROUP_CHAINS = CHAINS / GROUPS;
  localparam int unsigned GROUP_CELLS = GROUP_CHAINS * CHAIN_LENGTH;

  // arithmetic
  localparam int unsigned PIXEL_WIDTH = 8;
  localparam int unsigned WEIGHT_WIDTH = 4;
  localparam int unsigned HALF_WEIGHT_WIDTH = WEIGHT_WIDTH / 2;
  localparam int unsigned PARTIAL_WIDTH = PIXEL_WIDTH + HALF_WEIGHT_WIDTH;
  localparam int unsigned PRODUCT_WIDTH = PIXEL_WIDTH + WEIGHT_WIDTH;
  localparam int unsigned SUM_WIDTH = 16;
  localparam int unsigned SUM_LOW_WIDTH = 8;
  localparam int unsigned SUM_HIGH_WIDTH = SUM_WIDTH - SUM_LOW_WIDTH;
  localparam int unsigned SUM_CARRY_WIDTH = SUM_LOW_WIDTH + 1;
  localparam int unsigned PRODUCT_HIGH_WIDTH = PRODUCT_WIDTH - SUM_LOW_WIDTH;

  // array geometry, 5x5 kernel over rows of ROW_LENGTH pixels
  localparam int unsigned KERNEL_ROWS = 5;
  localparam int unsigned KERNEL_COLUMNS = 5;
  localparam int unsigned CELLS = KERNEL_ROWS * KERNEL_COLUMNS;
  localparam int unsigned ROW_LENGTH = 597;
  localparam int unsigned ADDER_STAGES = 2;
  localparam int unsigned SHIFT_STAGES = ADDER_STAGES + 1;
  localparam int unsigned ROW_GAP = ROW_LENGTH - KERNEL_COLUMNS;

  // coefficient memory
  localparam int unsigned COEF_DEPTH = 32;
  localparam int unsigned COEF_ADDR_WIDTH = $clog2(COEF_DEPTH);

  typedef struct packed {
    logic valid;
    logic [PIXEL_WIDTH-1:0] pixel;
  } pixel_t;

  typedef struct packed {
    logic valid;
    logic [SUM_WIDTH-1:0] total;
  } sum_t;

  typedef struct packed {
    logic valid;
    logic [WEIGHT_WIDTH-1:0] weight;
  } weight_t;

  typedef struct packed {
    logic valid;
    logic [PIXEL_WIDTH-1:0] pixel;
    logic coef_load;
    logic coef_write;
    logic [COEF_ADDR_WIDTH-1:0] coef_addr;
    logic [WEIGHT_WIDTH-1:0] coef_data;
  } fn_in_t;

  localparam int unsigned FN_IN_WIDTH = $bits(fn_in_t);
  localparam int unsigned FN_OUT_WIDTH = $bits(sum_t);

  typedef struct packed {
    pixel_t [SHIFT_STAGES-1:0] shift;
    weight_t weight;
    logic multiply_valid;
    logic [PARTIAL_WIDTH-1:0] partial_low;
    logic [PARTIAL_WIDTH-1:0] partial_high;
    logic product_valid;
    logic [PRODUCT_WIDTH-1:0] term;
    logic add_valid;
    logic [SUM_CARRY_WIDTH-1:0] sum_low;
    logic [SUM_HIGH_WIDTH-1:0] sum_high;
    logic [PRODUCT_HIGH_WIDTH-1:0] product_high;
    sum_t result;
  } cell_state_t;

  typedef struct packed {
    fn_in_t fn_in;
    logic [COEF_ADDR_WIDTH-1:0] read_addr;
    weight_t coef;
  } input_state_t;

  localparam int unsigned CELL_BITS = $bits(cell_state_t);
  localparam int unsigned INPUT_BITS = $bits(input_state_t);
  localparam int unsigned OUTPUT_BITS = $bits(sum_t);
  localparam int unsigned STAGE_BITS = $bits(pixel_t);

  // clock group of each cell
  localparam int unsigned GROUP1_FIRST_CELL = 6;
  localparam int unsigned GROUP2_FIRST_CELL = 13;
  localparam int unsigned GROUP3_FIRST_CELL = 19;

  // The row-gap lines are split between groups so that every group holds
  // exactly GROUP_CELLS scan cells. Gap line k follows cell 5k+4.
  localparam int unsigned GAP2_STAGES_GROUP1 = 585;
  localparam int unsigned GAP2_STAGES_GROUP2 = 6;
  localparam int unsigned GAP2_STAGES_GROUP0 = ROW_GAP - GAP2_STAGES_GROUP1 - GAP2_STAGES_GROUP2;
  localparam int unsigned GAP3_STAGES_GROUP2 = 590;
  localparam int unsigned GAP3_STAGES_GROUP3 = ROW_GAP - GAP3_STAGES_GROUP2;

  // uncontrolled capture cells, at the tail of one chain in groups 0, 2 and 3
  localparam int unsigned PROBE_CELLS_GROUP0 = 3;
  localparam int unsigned PROBE_CELLS_GROUP2 = 6;
  localparam int unsigned PROBE_CELLS_GROUP3 = 7;
  localparam int unsigned PROBE_WIDTH = PROBE_CELLS_GROUP0 + PROBE_CELLS_GROUP2 + PROBE_CELLS_GROUP3;
  localparam int unsigned X_CHAIN_COUNT = 3;
  localparam int unsigned X_CHAINS[X_CHAIN_COUNT] = '{39, 119, 159};

  // test points
  localparam int unsigned TP_COUNT = 32;
  localparam int unsigned TP_PER_GROUP = TP_COUNT / GROUPS;

  // Units that can carry test points, on a bit of their scan state. Cell k is unit k.
  localparam int unsigned UNIT_INPUT = CELLS;
  localparam int unsigned UNIT_OUTPUT = CELLS + 1;
  localparam int unsigned UNIT_GAP1 = CELLS + 2;
  localparam int unsigned UNIT_GAP2_GROUP1 = CELLS + 3;
  localparam int unsigned UNIT_GAP2_GROUP2 = CELLS + 4;
  localparam int unsigned UNIT_GAP2_GROUP0 = CELLS + 5;
  localparam int unsigned UNIT_GAP3_GROUP2 = CELLS + 6;
  localparam int unsigned UNIT_GAP3_GROUP3 = CELLS + 7;
  localparam int unsigned UNIT_GAP4 = CELLS + 8;
  localparam int unsigned UNITS = CELLS + 9;

  function automatic int unsigned cell_group(int unsigned index);
    if (index >= GROUP3_FIRST_CELL) return 3;
    if (index >= GROUP2_FIRST_CELL) return 2;
    if (index >= GROUP1_FIRST_CELL) return 1;
    return 0;
  endfunction

endpackage
