module wtn_tb_otp (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr
);

  localparam int unsigned DEPTH = 1 << 16;

  typedef enum int {
    INJECT_SLVERR,
    INJECT_CORRUPT,
    INJECT_HOLD
  } inject_kind_e;

  // one injected event on a word address and attempt (1 = first read of that word)
  typedef struct {
    int unsigned word;
    int unsigned attempt;
    inject_kind_e kind;
    int unsigned cycles;
  } inject_t;

  logic [31:0] image[DEPTH];
  inject_t injects[$];
  int unsigned attempts[int unsigned];

  int unsigned max_wait = 0;
  bit trace_reads = $test$plusargs("otp_trace");
  logic [31:0] wait_state = 32'h1;

  // set by a test to end an indefinite hold
  bit hold_release;
  int unsigned transfers;
  int unsigned holds_seen;
  longint unsigned edge_count = 0;
  longint unsigned last_setup_edge;

  typedef enum int {
    IDLE,
    ACCESS
  } state_e;
  state_e state;
  int unsigned wait_left;
  bit hold_forever;
  logic [31:0] data_q;
  logic error_q;

  always @(posedge clk) edge_count <= edge_count + 1;

  function automatic void clear();
    foreach (image[n]) image[n] = '0;
    injects.delete();
    attempts.delete();
    transfers = 0;
    holds_seen = 0;
  endfunction

  function automatic void seed(int unsigned value, int unsigned wait_max);
    wait_state = value;
    max_wait = wait_max;
  endfunction

  function automatic void load(string path);
    $readmemh(path, image);
  endfunction

  function automatic void inject(int unsigned word, int unsigned attempt, inject_kind_e kind,
                                 int unsigned cycles = 0);
    inject_t entry;
    entry.word = word;
    entry.attempt = attempt;
    entry.kind = kind;
    entry.cycles = cycles;
    injects.push_back(entry);
  endfunction

  function automatic int unsigned attempts_of(int unsigned word);
    return attempts.exists(word) ? attempts[word] : 0;
  endfunction

  // setup phase: decide data, error and wait states of the access
  task automatic start(input logic [31:0] addr);
    int unsigned word;
    int unsigned attempt;
    word = addr[17:2];
    if (addr[31:18] != '0 || addr[1:0] != '0)
      wtn_tb_pkg::fail($sformatf("otp: address 0x%08h outside the image", addr));
    attempt = attempts_of(word) + 1;
    if (trace_reads) $display("%t otp: read 0x%08h attempt %0d", $realtime, addr, attempt);
    attempts[word] = attempt;
    transfers++;
    data_q = image[word];
    error_q = 1'b0;
    wait_left = max_wait == 0 ? 0 : wtn_tb_pkg::xorshift(wait_state) % (max_wait + 1);
    hold_forever = 0;
    foreach (injects[n]) begin
      if (injects[n].word == word && injects[n].attempt == attempt) begin
        case (injects[n].kind)
          INJECT_SLVERR: error_q = 1'b1;
          INJECT_CORRUPT: data_q = data_q ^ 32'h0001_0000;
          INJECT_HOLD: begin
            holds_seen++;
            if (injects[n].cycles == 0) hold_forever = 1;
            else wait_left = injects[n].cycles;
          end
          default: ;
        endcase
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      pready <= 1'b0;
      pslverr <= 1'b0;
      prdata <= '0;
    end else begin
      case (state)
        IDLE: begin
          if (psel && !penable) begin
            start(paddr);
            last_setup_edge = edge_count + 1;
            state <= ACCESS;
            pready <= wait_left == 0 && !hold_forever;
            pslverr <= wait_left == 0 && !hold_forever && error_q;
            prdata <= wait_left == 0 && !hold_forever ? data_q : 32'hDEAD_BEEF;
          end else begin
            pready <= 1'b0;
            pslverr <= 1'b0;
          end
        end
        default: begin
          if (psel && !penable) begin
            start(paddr);
            last_setup_edge = edge_count + 1;
            pready <= wait_left == 0 && !hold_forever;
            pslverr <= wait_left == 0 && !hold_forever && error_q;
            prdata <= wait_left == 0 && !hold_forever ? data_q : 32'hDEAD_BEEF;
          end else if (psel && penable && pready) begin
            state <= IDLE;
            pready <= 1'b0;
            pslverr <= 1'b0;
          end else if (hold_forever) begin
            if (hold_release) begin
              hold_forever = 0;
              hold_release = 0;
              pready <= 1'b1;
              pslverr <= error_q;
              prdata <= data_q;
            end
          end else if (wait_left > 0) begin
            wait_left = wait_left - 1;
            if (wait_left == 0) begin
              pready <= 1'b1;
              pslverr <= error_q;
              prdata <= data_q;
            end
          end
        end
      endcase
    end
  end

endmodule
