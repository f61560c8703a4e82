[tasks]
train
switch
switch_tester_reset
phase

[options]
train: mode prove
train: depth 12
switch: mode prove
switch_tester_reset: mode prove
phase: mode prove
switch: multiclock on
switch_tester_reset: multiclock on
phase: multiclock on

[engines]
train: smtbmc yices
switch: abc orpos; pdr
switch_tester_reset: abc orpos; pdr
phase: abc orpos; pdr

[script]
train: read_slang wtn_pkg.sv wtn_ctrl_if.sv wtn_occ_if.sv wtn_rst_sync.sv wtn_fv_occ_gate.sv wtn_occ.sv wtn_fv_occ_train.sv --top wtn_fv_occ_train
switch: read_slang -G TESTER_RESETS=0 wtn_pkg.sv wtn_ctrl_if.sv wtn_occ_if.sv wtn_rst_sync.sv wtn_clk_gate.sv wtn_clk_gate_fall.sv wtn_clk_or.sv wtn_clk_inv.sv wtn_clk_mux.sv wtn_occ.sv wtn_fv_occ.sv --top wtn_fv_occ
switch_tester_reset: read_slang -G TESTER_RESETS=1 wtn_pkg.sv wtn_ctrl_if.sv wtn_occ_if.sv wtn_rst_sync.sv wtn_clk_gate.sv wtn_clk_gate_fall.sv wtn_clk_or.sv wtn_clk_inv.sv wtn_clk_mux.sv wtn_occ.sv wtn_fv_occ.sv --top wtn_fv_occ
phase: read_slang -G TESTER_RESETS=0 -G PHASES=1 wtn_pkg.sv wtn_ctrl_if.sv wtn_occ_if.sv wtn_rst_sync.sv wtn_clk_gate.sv wtn_clk_gate_fall.sv wtn_clk_or.sv wtn_clk_inv.sv wtn_clk_mux.sv wtn_occ.sv wtn_fv_occ.sv --top wtn_fv_occ
train: prep -top wtn_fv_occ_train
switch: prep -top wtn_fv_occ
switch_tester_reset: prep -top wtn_fv_occ
phase: prep -top wtn_fv_occ
setundef -undriven -anyseq
switch: formalff -clk2ff w:gclk %co:+[CLK] c:* %i
switch: select -assert-none w:gclk %co:+[CLK] c:* %i
switch_tester_reset: formalff -clk2ff w:gclk %co:+[CLK] c:* %i
switch_tester_reset: select -assert-none w:gclk %co:+[CLK] c:* %i
phase: formalff -clk2ff w:gclk %co:+[CLK] c:* %i
phase: select -assert-none w:gclk %co:+[CLK] c:* %i

[files]
../../rtl/wtn_pkg.sv
../../rtl/wtn_ctrl_if.sv
../../rtl/wtn_occ_if.sv
../../rtl/wtn_rst_sync.sv
../../rtl/wtn_clk_gate.sv
../../rtl/wtn_clk_gate_fall.sv
../../rtl/wtn_clk_or.sv
../../rtl/wtn_clk_inv.sv
../../rtl/wtn_clk_mux.sv
../../rtl/wtn_occ.sv
wtn_fv_occ.sv
wtn_fv_occ_gate.sv
wtn_fv_occ_train.sv
