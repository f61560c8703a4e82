[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang wtn_pkg.sv wtn_tb_jtag_pkg.sv wtn_clk_inv.sv wtn_tap.sv wtn_fv_tap.sv --top wtn_fv_tap
prep -top wtn_fv_tap
formalff -clk2ff w:gclk %co:+[CLK] c:* %i
select -assert-none w:gclk %co:+[CLK] c:* %i

[files]
../../rtl/wtn_pkg.sv
../../rtl/wtn_clk_inv.sv
../../rtl/wtn_tap.sv
../tb/wtn_tb_jtag_pkg.sv
wtn_fv_tap.sv
