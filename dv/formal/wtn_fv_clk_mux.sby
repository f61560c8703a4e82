[tasks]
fast
slow
tester_reset_slow

[options]
mode prove
multiclock on

[engines]
abc orpos; pdr

[script]
fast: read_slang -G B_MIN_HALF=4 -G B_MAX_HALF=4 -G RESET_EDGES=4 -G TESTER_RESETS=1 wtn_clk_gate.sv wtn_clk_or.sv wtn_clk_inv.sv wtn_clk_mux.sv wtn_rst_sync.sv wtn_fv_clk_mux.sv --top wtn_fv_clk_mux
slow: read_slang -G B_MIN_HALF=4 -G B_MAX_HALF=6 -G RESET_EDGES=4 -G TESTER_RESETS=0 wtn_clk_gate.sv wtn_clk_or.sv wtn_clk_inv.sv wtn_clk_mux.sv wtn_rst_sync.sv wtn_fv_clk_mux.sv --top wtn_fv_clk_mux
tester_reset_slow: read_slang -G B_MIN_HALF=4 -G B_MAX_HALF=6 -G RESET_EDGES=4 -G TESTER_RESETS=1 wtn_clk_gate.sv wtn_clk_or.sv wtn_clk_inv.sv wtn_clk_mux.sv wtn_rst_sync.sv wtn_fv_clk_mux.sv --top wtn_fv_clk_mux
prep -top wtn_fv_clk_mux
formalff -clk2ff w:gclk %co:+[CLK] c:* %i
select -assert-none w:gclk %co:+[CLK] c:* %i

[files]
../../rtl/wtn_clk_gate.sv
../../rtl/wtn_clk_or.sv
../../rtl/wtn_clk_inv.sv
../../rtl/wtn_clk_mux.sv
../../rtl/wtn_rst_sync.sv
wtn_fv_clk_mux.sv
