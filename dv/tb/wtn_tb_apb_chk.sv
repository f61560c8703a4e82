module wtn_tb_apb_chk #(
    parameter int unsigned ADDR_W = 12,
    parameter bit READ_ONLY = 0,
    parameter int unsigned MAX_WAIT = 16,
    parameter string NAME = "apb"
) (
    input logic              clk,
    input logic              rst_n,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [ADDR_W-1:0] paddr,
    input logic [      31:0] pwdata,
    input logic [       3:0] pstrb,
    input logic [       2:0] pprot,
    input logic              pready,
    input logic              pslverr
);

  logic [2:0] reset_history = '1;
  int unsigned wait_cycles;

  always @(posedge clk) begin
    reset_history <= {reset_history[1:0], rst_n};
    if (!rst_n || !(psel && penable)) wait_cycles <= 0;
    else if (!pready) wait_cycles <= wait_cycles + 1;
    else wait_cycles <= 0;
  end

  // master rules
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else wtn_tb_pkg::fail($sformatf("%s: penable without psel", NAME));

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else wtn_tb_pkg::fail($sformatf("%s: setup phase not followed by an access phase", NAME));

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(penable) |-> $past(psel && !penable))
  else wtn_tb_pkg::fail($sformatf("%s: access phase without setup", NAME));

  a_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !(penable && pready) |=> psel && $stable(paddr) && $stable(pwrite) && $stable(pstrb)
      && $stable(pprot) && (!pwrite || $stable(pwdata)))
  else wtn_tb_pkg::fail($sformatf("%s: transfer changed or abandoned before pready", NAME));

  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable)
  else wtn_tb_pkg::fail($sformatf("%s: penable held after completion", NAME));

  a_read_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == '0)
  else wtn_tb_pkg::fail($sformatf("%s: read with pstrb set", NAME));

  if (READ_ONLY) begin : g_read_only
    a_read_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        psel |-> !pwrite && pwdata == '0 && pstrb == '0 && pprot == '0)
    else wtn_tb_pkg::fail($sformatf("%s: controls not zero", NAME));

    a_idle_in_reset :
    assert property (@(posedge clk) wtn_tb_pkg::armed && ((!rst_n && !reset_history[0]) || (rst_n && !(reset_history[0] && reset_history[1]))) |-> !psel)
    else wtn_tb_pkg::fail($sformatf("%s: select during reset", NAME));
  end

  // slave rules
  a_ready_low_in_reset :
  assert property (@(posedge clk) wtn_tb_pkg::armed && ((!rst_n && !reset_history[0]) || (rst_n && !(reset_history[0] && reset_history[1]))) |-> !pready)
  else wtn_tb_pkg::fail($sformatf("%s: pready during reset", NAME));

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles <= MAX_WAIT)
  else wtn_tb_pkg::fail($sformatf("%s: more than %0d wait states", NAME, MAX_WAIT));

endmodule
