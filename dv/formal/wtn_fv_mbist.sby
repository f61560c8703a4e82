[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang wtn_pkg.sv wtn_mbist_if.sv wtn_occ_if.sv wtn_ctrl_if.sv wtn_mbist.sv wtn_fv_mbist.sv --top wtn_fv_mbist
prep -top wtn_fv_mbist
setundef -undriven -anyseq
formalff -clk2ff w:gclk %co:+[CLK] c:* %i
select -assert-none w:gclk %co:+[CLK] c:* %i

[files]
../../rtl/wtn_pkg.sv
../../rtl/wtn_mbist_if.sv
../../rtl/wtn_occ_if.sv
../../rtl/wtn_ctrl_if.sv
../../rtl/wtn_mbist.sv
wtn_fv_mbist.sv
